// Memory port
module ntv_mem
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    ntv_mem_rd_if.mem host_cmd_rd,
    ntv_mem_rd_if.mem host_dma_rd,
    ntv_mem_rd_if.mem nal_rd,
    ntv_mem_rd_if.mem bectl_rd,
    ntv_mem_rd_if.mem mvp_rd,
    ntv_mem_rd_if.mem refc_rd,
    ntv_mem_wr_if.mem host_cpl_wr,
    ntv_mem_wr_if.mem nal_wr,
    ntv_mem_wr_if.mem mbsyn_wr,
    ntv_mem_wr_if.mem mvp_wr,
    ntv_mem_wr_if.mem dbf_wr,
    ntv_mem_wr_if.mem dpb_wr,
    ntv_ctxtab_if.user ctxtab,
    ntv_memstat_if.mem memstat
);

  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  addr_t [NUM_RD_CLIENTS-1:0] rd_req_addr;
  ctx_t [NUM_RD_CLIENTS-1:0] rd_req_ctx;
  job_t [NUM_RD_CLIENTS-1:0] rd_req_job;
  logic [NUM_RD_CLIENTS-1:0] rd_rsp_valid;
  beat_t rd_rsp_data;
  logic rd_rsp_last;
  logic rd_rsp_err;
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  addr_t [NUM_WR_CLIENTS-1:0] wr_req_addr;
  ctx_t [NUM_WR_CLIENTS-1:0] wr_req_ctx;
  job_t [NUM_WR_CLIENTS-1:0] wr_req_job;
  beat_t [NUM_WR_CLIENTS-1:0] wr_req_data;
  strb_t [NUM_WR_CLIENTS-1:0] wr_req_strb;
  logic [NUM_WR_CLIENTS-1:0] wr_req_last;
  logic [NUM_WR_CLIENTS-1:0] wr_rsp_valid;
  logic [NUM_WR_CLIENTS-1:0] wr_rsp_err;

  // Gather read clients
  assign rd_req_valid[RD_HOST_CMD] = host_cmd_rd.req_valid;
  assign rd_req_addr[RD_HOST_CMD] = host_cmd_rd.req_addr;
  assign rd_req_ctx[RD_HOST_CMD] = host_cmd_rd.req_ctx;
  assign rd_req_job[RD_HOST_CMD] = host_cmd_rd.req_job;
  assign host_cmd_rd.req_ready = rd_req_ready[RD_HOST_CMD];
  assign host_cmd_rd.rsp_valid = rd_rsp_valid[RD_HOST_CMD];
  assign host_cmd_rd.rsp_data = rd_rsp_data;
  assign host_cmd_rd.rsp_last = rd_rsp_last;
  assign host_cmd_rd.rsp_err = rd_rsp_err;

  assign rd_req_valid[RD_HOST_DMA] = host_dma_rd.req_valid;
  assign rd_req_addr[RD_HOST_DMA] = host_dma_rd.req_addr;
  assign rd_req_ctx[RD_HOST_DMA] = host_dma_rd.req_ctx;
  assign rd_req_job[RD_HOST_DMA] = host_dma_rd.req_job;
  assign host_dma_rd.req_ready = rd_req_ready[RD_HOST_DMA];
  assign host_dma_rd.rsp_valid = rd_rsp_valid[RD_HOST_DMA];
  assign host_dma_rd.rsp_data = rd_rsp_data;
  assign host_dma_rd.rsp_last = rd_rsp_last;
  assign host_dma_rd.rsp_err = rd_rsp_err;

  assign rd_req_valid[RD_NAL_PS] = nal_rd.req_valid;
  assign rd_req_addr[RD_NAL_PS] = nal_rd.req_addr;
  assign rd_req_ctx[RD_NAL_PS] = nal_rd.req_ctx;
  assign rd_req_job[RD_NAL_PS] = nal_rd.req_job;
  assign nal_rd.req_ready = rd_req_ready[RD_NAL_PS];
  assign nal_rd.rsp_valid = rd_rsp_valid[RD_NAL_PS];
  assign nal_rd.rsp_data = rd_rsp_data;
  assign nal_rd.rsp_last = rd_rsp_last;
  assign nal_rd.rsp_err = rd_rsp_err;

  assign rd_req_valid[RD_BECTL_REC] = bectl_rd.req_valid;
  assign rd_req_addr[RD_BECTL_REC] = bectl_rd.req_addr;
  assign rd_req_ctx[RD_BECTL_REC] = bectl_rd.req_ctx;
  assign rd_req_job[RD_BECTL_REC] = bectl_rd.req_job;
  assign bectl_rd.req_ready = rd_req_ready[RD_BECTL_REC];
  assign bectl_rd.rsp_valid = rd_rsp_valid[RD_BECTL_REC];
  assign bectl_rd.rsp_data = rd_rsp_data;
  assign bectl_rd.rsp_last = rd_rsp_last;
  assign bectl_rd.rsp_err = rd_rsp_err;

  assign rd_req_valid[RD_MVP_COL] = mvp_rd.req_valid;
  assign rd_req_addr[RD_MVP_COL] = mvp_rd.req_addr;
  assign rd_req_ctx[RD_MVP_COL] = mvp_rd.req_ctx;
  assign rd_req_job[RD_MVP_COL] = mvp_rd.req_job;
  assign mvp_rd.req_ready = rd_req_ready[RD_MVP_COL];
  assign mvp_rd.rsp_valid = rd_rsp_valid[RD_MVP_COL];
  assign mvp_rd.rsp_data = rd_rsp_data;
  assign mvp_rd.rsp_last = rd_rsp_last;
  assign mvp_rd.rsp_err = rd_rsp_err;

  assign rd_req_valid[RD_REFC] = refc_rd.req_valid;
  assign rd_req_addr[RD_REFC] = refc_rd.req_addr;
  assign rd_req_ctx[RD_REFC] = refc_rd.req_ctx;
  assign rd_req_job[RD_REFC] = refc_rd.req_job;
  assign refc_rd.req_ready = rd_req_ready[RD_REFC];
  assign refc_rd.rsp_valid = rd_rsp_valid[RD_REFC];
  assign refc_rd.rsp_data = rd_rsp_data;
  assign refc_rd.rsp_last = rd_rsp_last;
  assign refc_rd.rsp_err = rd_rsp_err;

  // Gather write clients
  assign wr_req_valid[WR_HOST_CPL] = host_cpl_wr.req_valid;
  assign wr_req_addr[WR_HOST_CPL] = host_cpl_wr.req_addr;
  assign wr_req_ctx[WR_HOST_CPL] = host_cpl_wr.req_ctx;
  assign wr_req_job[WR_HOST_CPL] = host_cpl_wr.req_job;
  assign wr_req_data[WR_HOST_CPL] = host_cpl_wr.req_data;
  assign wr_req_strb[WR_HOST_CPL] = host_cpl_wr.req_strb;
  assign wr_req_last[WR_HOST_CPL] = host_cpl_wr.req_last;
  assign host_cpl_wr.req_ready = wr_req_ready[WR_HOST_CPL];
  assign host_cpl_wr.rsp_valid = wr_rsp_valid[WR_HOST_CPL];
  assign host_cpl_wr.rsp_err = wr_rsp_err[WR_HOST_CPL];

  assign wr_req_valid[WR_NAL_PS] = nal_wr.req_valid;
  assign wr_req_addr[WR_NAL_PS] = nal_wr.req_addr;
  assign wr_req_ctx[WR_NAL_PS] = nal_wr.req_ctx;
  assign wr_req_job[WR_NAL_PS] = nal_wr.req_job;
  assign wr_req_data[WR_NAL_PS] = nal_wr.req_data;
  assign wr_req_strb[WR_NAL_PS] = nal_wr.req_strb;
  assign wr_req_last[WR_NAL_PS] = nal_wr.req_last;
  assign nal_wr.req_ready = wr_req_ready[WR_NAL_PS];
  assign nal_wr.rsp_valid = wr_rsp_valid[WR_NAL_PS];
  assign nal_wr.rsp_err = wr_rsp_err[WR_NAL_PS];

  assign wr_req_valid[WR_MBSYN_REC] = mbsyn_wr.req_valid;
  assign wr_req_addr[WR_MBSYN_REC] = mbsyn_wr.req_addr;
  assign wr_req_ctx[WR_MBSYN_REC] = mbsyn_wr.req_ctx;
  assign wr_req_job[WR_MBSYN_REC] = mbsyn_wr.req_job;
  assign wr_req_data[WR_MBSYN_REC] = mbsyn_wr.req_data;
  assign wr_req_strb[WR_MBSYN_REC] = mbsyn_wr.req_strb;
  assign wr_req_last[WR_MBSYN_REC] = mbsyn_wr.req_last;
  assign mbsyn_wr.req_ready = wr_req_ready[WR_MBSYN_REC];
  assign mbsyn_wr.rsp_valid = wr_rsp_valid[WR_MBSYN_REC];
  assign mbsyn_wr.rsp_err = wr_rsp_err[WR_MBSYN_REC];

  assign wr_req_valid[WR_MVP_MOTION] = mvp_wr.req_valid;
  assign wr_req_addr[WR_MVP_MOTION] = mvp_wr.req_addr;
  assign wr_req_ctx[WR_MVP_MOTION] = mvp_wr.req_ctx;
  assign wr_req_job[WR_MVP_MOTION] = mvp_wr.req_job;
  assign wr_req_data[WR_MVP_MOTION] = mvp_wr.req_data;
  assign wr_req_strb[WR_MVP_MOTION] = mvp_wr.req_strb;
  assign wr_req_last[WR_MVP_MOTION] = mvp_wr.req_last;
  assign mvp_wr.req_ready = wr_req_ready[WR_MVP_MOTION];
  assign mvp_wr.rsp_valid = wr_rsp_valid[WR_MVP_MOTION];
  assign mvp_wr.rsp_err = wr_rsp_err[WR_MVP_MOTION];

  assign wr_req_valid[WR_DBF_PIXEL] = dbf_wr.req_valid;
  assign wr_req_addr[WR_DBF_PIXEL] = dbf_wr.req_addr;
  assign wr_req_ctx[WR_DBF_PIXEL] = dbf_wr.req_ctx;
  assign wr_req_job[WR_DBF_PIXEL] = dbf_wr.req_job;
  assign wr_req_data[WR_DBF_PIXEL] = dbf_wr.req_data;
  assign wr_req_strb[WR_DBF_PIXEL] = dbf_wr.req_strb;
  assign wr_req_last[WR_DBF_PIXEL] = dbf_wr.req_last;
  assign dbf_wr.req_ready = wr_req_ready[WR_DBF_PIXEL];
  assign dbf_wr.rsp_valid = wr_rsp_valid[WR_DBF_PIXEL];
  assign dbf_wr.rsp_err = wr_rsp_err[WR_DBF_PIXEL];

  assign wr_req_valid[WR_DPB_DESC] = dpb_wr.req_valid;
  assign wr_req_addr[WR_DPB_DESC] = dpb_wr.req_addr;
  assign wr_req_ctx[WR_DPB_DESC] = dpb_wr.req_ctx;
  assign wr_req_job[WR_DPB_DESC] = dpb_wr.req_job;
  assign wr_req_data[WR_DPB_DESC] = dpb_wr.req_data;
  assign wr_req_strb[WR_DPB_DESC] = dpb_wr.req_strb;
  assign wr_req_last[WR_DPB_DESC] = dpb_wr.req_last;
  assign dpb_wr.req_ready = wr_req_ready[WR_DPB_DESC];
  assign dpb_wr.rsp_valid = wr_rsp_valid[WR_DPB_DESC];
  assign dpb_wr.rsp_err = wr_rsp_err[WR_DPB_DESC];

  // Use one burst form, two 32-byte beats, normal non-cacheable bufferable
  assign m_axi_arlen = 8'd1;
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  logic rd_accept_valid;
  ctx_t rd_accept_ctx;
  job_t rd_accept_job;
  logic rd_accept_host;
  logic rd_finish_valid;
  ctx_t rd_finish_ctx;
  job_t rd_finish_job;
  logic rd_finish_host;
  logic rd_finish_err;
  logic wr_accept_valid;
  ctx_t wr_accept_ctx;
  job_t wr_accept_job;
  logic wr_accept_host;
  logic wr_finish_valid;
  ctx_t wr_finish_ctx;
  job_t wr_finish_job;
  logic wr_finish_host;
  logic wr_finish_err;
  logic wr_drop_valid;
  ctx_t wr_drop_ctx;
  job_t wr_drop_job;
  logic wr_drop_host;

  // Read arbitration and routing
  ntv_mem_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .hold(memstat.hold),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr(rd_req_addr),
      .req_ctx(rd_req_ctx),
      .req_job(rd_req_job),
      .rsp_valid(rd_rsp_valid),
      .rsp_data(rd_rsp_data),
      .rsp_last(rd_rsp_last),
      .rsp_err(rd_rsp_err),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .accept_valid(rd_accept_valid),
      .accept_ctx(rd_accept_ctx),
      .accept_job(rd_accept_job),
      .accept_host(rd_accept_host),
      .finish_valid(rd_finish_valid),
      .finish_ctx(rd_finish_ctx),
      .finish_job(rd_finish_job),
      .finish_host(rd_finish_host),
      .finish_err(rd_finish_err)
  );

  // Write arbitration and guard
  ntv_mem_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .hold(memstat.hold),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_addr(wr_req_addr),
      .req_ctx(wr_req_ctx),
      .req_job(wr_req_job),
      .req_data(wr_req_data),
      .req_strb(wr_req_strb),
      .req_last(wr_req_last),
      .rsp_valid(wr_rsp_valid),
      .rsp_err(wr_rsp_err),
      .ctx_entry(ctxtab.entry),
      .cpl_base(ctxtab.cpl_base),
      .cpl_bytes(ctxtab.cpl_bytes),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .accept_valid(wr_accept_valid),
      .accept_ctx(wr_accept_ctx),
      .accept_job(wr_accept_job),
      .accept_host(wr_accept_host),
      .finish_valid(wr_finish_valid),
      .finish_ctx(wr_finish_ctx),
      .finish_job(wr_finish_job),
      .finish_host(wr_finish_host),
      .finish_err(wr_finish_err),
      .drop_valid(wr_drop_valid),
      .drop_ctx(wr_drop_ctx),
      .drop_job(wr_drop_job),
      .drop_host(wr_drop_host),
      .guard_fault(memstat.guard_fault)
  );

  // Decode the requests offered by every client except command fetch and completion writes
  logic [ NUM_CTX-1:0] offer_ctx;
  logic [NUM_JOBS-1:0] offer_job;

  always_comb begin
    offer_ctx = '0;
    offer_job = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      if (c != RD_HOST_CMD && rd_req_valid[c]) begin
        offer_ctx[rd_req_ctx[c]] = 1'b1;
        offer_job[rd_req_job[c]] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      if (c != WR_HOST_CPL && wr_req_valid[c]) begin
        offer_ctx[wr_req_ctx[c]] = 1'b1;
        offer_job[wr_req_job[c]] = 1'b1;
      end
    end
  end

  // Outstanding counts and error reports
  ntv_mem_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .rd_accept_valid(rd_accept_valid),
      .rd_accept_ctx(rd_accept_ctx),
      .rd_accept_job(rd_accept_job),
      .rd_accept_host(rd_accept_host),
      .rd_finish_valid(rd_finish_valid),
      .rd_finish_ctx(rd_finish_ctx),
      .rd_finish_job(rd_finish_job),
      .rd_finish_host(rd_finish_host),
      .rd_finish_err(rd_finish_err),
      .wr_accept_valid(wr_accept_valid),
      .wr_accept_ctx(wr_accept_ctx),
      .wr_accept_job(wr_accept_job),
      .wr_accept_host(wr_accept_host),
      .wr_finish_valid(wr_finish_valid),
      .wr_finish_ctx(wr_finish_ctx),
      .wr_finish_job(wr_finish_job),
      .wr_finish_host(wr_finish_host),
      .wr_finish_err(wr_finish_err),
      .wr_drop_valid(wr_drop_valid),
      .wr_drop_ctx(wr_drop_ctx),
      .wr_drop_job(wr_drop_job),
      .wr_drop_host(wr_drop_host),
      .offer_ctx(offer_ctx),
      .offer_job(offer_job),
      .err_valid(memstat.err_valid),
      .err_ctx(memstat.err_ctx),
      .err_job(memstat.err_job),
      .err_write(memstat.err_write),
      .err_host(memstat.err_host),
      .job_busy(memstat.job_busy),
      .ctx_busy(memstat.ctx_busy),
      .idle(memstat.idle)
  );

endmodule
