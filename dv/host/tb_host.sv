// Host unit testbench with a stand-in front end
module tb_host;
  import ntv_pkg::*;

  localparam longint unsigned CMD_BASE = 64'h10_0000;
  localparam longint unsigned CPL_BASE = 64'h20_0000;
  localparam longint unsigned BS_BASE = 64'h100_0000;
  localparam longint unsigned DPB_AREA = 64'h80_0000_0000 - 64'h1000_0000;
  localparam longint unsigned IBUF_AREA = 64'h40_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;
  logic irq;

  always #1 clk = ~clk;

  // AXI4-Lite
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [AXIL_ADDR_W-1:0] awaddr, araddr;
  logic [2:0] awprot, arprot;
  logic [AXIL_DATA_W-1:0] wdata, rdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic [1:0] bresp, rresp;

  // AXI4
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  axi_id_t m_awid, m_bid, m_arid, m_rid;
  addr_t m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [3:0] m_awcache, m_arcache;
  beat_t m_wdata, m_rdata;
  strb_t m_wstrb;

  ntv_mem_rd_if rd_port[NUM_RD_CLIENTS] ();
  ntv_mem_wr_if wr_port[NUM_WR_CLIENTS] ();
  ntv_ctxtab_if ctxtab ();
  ntv_memstat_if memstat ();
  ntv_stream_if stream ();
  ntv_cmpl_if cmpl ();
  ntv_ctxrst_if ctxrst ();

  ntv_host u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(awprot),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(arprot),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .irq(irq),
      .cmd_rd(rd_port[RD_HOST_CMD]),
      .dma_rd(rd_port[RD_HOST_DMA]),
      .cpl_wr(wr_port[WR_HOST_CPL]),
      .ctxtab(ctxtab),
      .memstat(memstat),
      .stream(stream),
      .cmpl(cmpl),
      .ctxrst(ctxrst)
  );

  ntv_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_awvalid),
      .m_axi_awready(m_awready),
      .m_axi_awid(m_awid),
      .m_axi_awaddr(m_awaddr),
      .m_axi_awlen(m_awlen),
      .m_axi_awsize(m_awsize),
      .m_axi_awburst(m_awburst),
      .m_axi_awcache(m_awcache),
      .m_axi_awprot(m_awprot),
      .m_axi_wvalid(m_wvalid),
      .m_axi_wready(m_wready),
      .m_axi_wdata(m_wdata),
      .m_axi_wstrb(m_wstrb),
      .m_axi_wlast(m_wlast),
      .m_axi_bvalid(m_bvalid),
      .m_axi_bready(m_bready),
      .m_axi_bid(m_bid),
      .m_axi_bresp(m_bresp),
      .m_axi_arvalid(m_arvalid),
      .m_axi_arready(m_arready),
      .m_axi_arid(m_arid),
      .m_axi_araddr(m_araddr),
      .m_axi_arlen(m_arlen),
      .m_axi_arsize(m_arsize),
      .m_axi_arburst(m_arburst),
      .m_axi_arcache(m_arcache),
      .m_axi_arprot(m_arprot),
      .m_axi_rvalid(m_rvalid),
      .m_axi_rready(m_rready),
      .m_axi_rid(m_rid),
      .m_axi_rdata(m_rdata),
      .m_axi_rresp(m_rresp),
      .m_axi_rlast(m_rlast),
      .host_cmd_rd(rd_port[RD_HOST_CMD]),
      .host_dma_rd(rd_port[RD_HOST_DMA]),
      .nal_rd(rd_port[RD_NAL_PS]),
      .bectl_rd(rd_port[RD_BECTL_REC]),
      .mvp_rd(rd_port[RD_MVP_COL]),
      .refc_rd(rd_port[RD_REFC]),
      .host_cpl_wr(wr_port[WR_HOST_CPL]),
      .nal_wr(wr_port[WR_NAL_PS]),
      .mbsyn_wr(wr_port[WR_MBSYN_REC]),
      .mvp_wr(wr_port[WR_MVP_MOTION]),
      .dbf_wr(wr_port[WR_DBF_PIXEL]),
      .dpb_wr(wr_port[WR_DPB_DESC]),
      .ctxtab(ctxtab),
      .memstat(memstat)
  );

  // Idle clients of the other units
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_idle
    if (c != RD_HOST_CMD && c != RD_HOST_DMA && c != RD_REFC) begin : g_tie
      assign rd_port[c].req_valid = 1'b0;
      assign rd_port[c].req_addr  = '0;
      assign rd_port[c].req_ctx   = '0;
      assign rd_port[c].req_job   = '0;
    end
  end

  // Stand-in back end: reference reads and pixel writes of one job
  logic ref_valid = 1'b0;
  addr_t ref_addr = '0;
  ctx_t back_ctx = '0;
  job_t back_job = '0;
  int unsigned ref_responses = 0;
  int unsigned ref_errors = 0;
  longint unsigned back_last_response = 0;

  assign rd_port[RD_REFC].req_valid = ref_valid;
  assign rd_port[RD_REFC].req_addr  = ref_addr;
  assign rd_port[RD_REFC].req_ctx   = back_ctx;
  assign rd_port[RD_REFC].req_job   = back_job;

  always @(posedge clk) begin
    if (rst_n && rd_port[RD_REFC].rsp_valid && rd_port[RD_REFC].rsp_last) begin
      ref_responses++;
      back_last_response = $time;
      if (rd_port[RD_REFC].rsp_err) ref_errors++;
    end
  end

  task automatic ref_read(input addr_t addr);
    bit take;
    @(posedge clk);
    ref_addr  <= addr;
    ref_valid <= 1'b1;
    do begin
      @(negedge clk);
      take = rd_port[RD_REFC].req_ready;
      @(posedge clk);
    end while (!take);
    ref_valid <= 1'b0;
  endtask

  // Pixel writes, also the stray write of the write guard cases
  logic pixel_valid = 1'b0;
  logic pixel_last = 1'b0;
  addr_t pixel_addr = '0;
  int unsigned pixel_responses = 0;
  int unsigned pixel_errors = 0;

  assign wr_port[WR_DBF_PIXEL].req_valid = pixel_valid;
  assign wr_port[WR_DBF_PIXEL].req_addr  = pixel_addr;
  assign wr_port[WR_DBF_PIXEL].req_ctx   = back_ctx;
  assign wr_port[WR_DBF_PIXEL].req_job   = back_job;
  assign wr_port[WR_DBF_PIXEL].req_data  = '1;
  assign wr_port[WR_DBF_PIXEL].req_strb  = '1;
  assign wr_port[WR_DBF_PIXEL].req_last  = pixel_last;

  always @(posedge clk) begin
    if (rst_n && wr_port[WR_DBF_PIXEL].rsp_valid) begin
      pixel_responses++;
      back_last_response = $time;
      if (wr_port[WR_DBF_PIXEL].rsp_err) pixel_errors++;
    end
  end

  task automatic pixel_write(input addr_t addr);
    bit take;
    @(posedge clk);
    pixel_addr  <= addr;
    pixel_valid <= 1'b1;
    pixel_last  <= 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      do begin
        @(negedge clk);
        take = wr_port[WR_DBF_PIXEL].req_ready;
        @(posedge clk);
      end while (!take);
      pixel_last <= 1'b1;
    end
    pixel_valid <= 1'b0;
    pixel_last  <= 1'b0;
  endtask

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_idle
    if (c != WR_HOST_CPL && c != WR_DBF_PIXEL) begin : g_tie
      assign wr_port[c].req_valid = 1'b0;
      assign wr_port[c].req_addr  = '0;
      assign wr_port[c].req_ctx   = '0;
      assign wr_port[c].req_job   = '0;
      assign wr_port[c].req_data  = '0;
      assign wr_port[c].req_strb  = '0;
      assign wr_port[c].req_last  = 1'b0;
    end
  end

  ntv_axil_master_bfm u_axil (
      .clk(clk),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr(awaddr),
      .awprot(awprot),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .bvalid(bvalid),
      .bready(bready),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr(araddr),
      .arprot(arprot),
      .rvalid(rvalid),
      .rready(rready),
      .rdata(rdata),
      .rresp(rresp)
  );

  ntv_axi_mem_bfm #(
      .SEED(11)
  ) u_axi_mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid(m_awid),
      .awaddr(m_awaddr),
      .awlen(m_awlen),
      .awsize(m_awsize),
      .awburst(m_awburst),
      .wvalid(m_wvalid),
      .wready(m_wready),
      .wdata(m_wdata),
      .wstrb(m_wstrb),
      .wlast(m_wlast),
      .bvalid(m_bvalid),
      .bready(m_bready),
      .bid(m_bid),
      .bresp(m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid(m_arid),
      .araddr(m_araddr),
      .arlen(m_arlen),
      .arsize(m_arsize),
      .arburst(m_arburst),
      .rvalid(m_rvalid),
      .rready(m_rready),
      .rid(m_rid),
      .rdata(m_rdata),
      .rresp(m_rresp),
      .rlast(m_rlast)
  );

  `include "ntv_cmd_tasks.svh"
  `include "fe_model.svh"
  `include "host_cases.svh"

endmodule
