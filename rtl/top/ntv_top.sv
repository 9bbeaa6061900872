// Niteroi-VDEC decoder top level
module ntv_top
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite register slave
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,

    // AXI4 memory master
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

    // Level interrupt
    output logic irq
);

  // Memory clients
  ntv_mem_rd_if host_cmd_rd ();
  ntv_mem_rd_if host_dma_rd ();
  ntv_mem_rd_if nal_rd ();
  ntv_mem_rd_if bectl_rd ();
  ntv_mem_rd_if mvp_rd ();
  ntv_mem_rd_if refc_rd ();
  ntv_mem_wr_if host_cpl_wr ();
  ntv_mem_wr_if nal_wr ();
  ntv_mem_wr_if mbsyn_wr ();
  ntv_mem_wr_if mvp_wr ();
  ntv_mem_wr_if dbf_wr ();
  ntv_mem_wr_if dpb_wr ();

  // Host side
  ntv_ctxtab_if ctxtab ();
  ntv_memstat_if memstat ();
  ntv_stream_if stream ();
  ntv_cmpl_if cmpl ();
  ntv_ctxrst_if ctxrst ();

  // Front end
  ntv_fe_evt_if fe_evt ();
  ntv_bits_if bits ();
  ntv_recw_if recw ();
  ntv_slice_res_if slice_res ();
  ntv_cabac_if cabac ();

  // Front end to back end
  ntv_picq_if picq ();
  ntv_ring_if ring ();
  ntv_picdone_if picdone ();

  // Back end
  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_motion_if motion_refc ();
  ntv_motion_if motion_dbf ();
  ntv_refwin_if refwin ();
  ntv_mbbuf_if #(
      .DATA_W(128),
      .ADDR_W(5)
  ) pred ();
  ntv_mbbuf_if #(
      .DATA_W(256),
      .ADDR_W(5)
  ) resid ();
  ntv_mbbuf_if #(
      .DATA_W(128),
      .ADDR_W(5)
  ) recon ();

  // Registers, rings, contexts and stream DMA
  ntv_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .cmd_rd(host_cmd_rd),
      .dma_rd(host_dma_rd),
      .cpl_wr(host_cpl_wr),
      .ctxtab(ctxtab),
      .memstat(memstat),
      .stream(stream),
      .cmpl(cmpl),
      .ctxrst(ctxrst)
  );

  // AXI4 master
  ntv_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .host_cmd_rd(host_cmd_rd),
      .host_dma_rd(host_dma_rd),
      .nal_rd(nal_rd),
      .bectl_rd(bectl_rd),
      .mvp_rd(mvp_rd),
      .refc_rd(refc_rd),
      .host_cpl_wr(host_cpl_wr),
      .nal_wr(nal_wr),
      .mbsyn_wr(mbsyn_wr),
      .mvp_wr(mvp_wr),
      .dbf_wr(dbf_wr),
      .dpb_wr(dpb_wr),
      .ctxtab(ctxtab),
      .memstat(memstat)
  );

  // NAL units, parameter sets and slice headers
  ntv_nal u_nal (
      .clk(clk),
      .rst_n(rst_n),
      .stream(stream),
      .ps_rd(nal_rd),
      .ps_wr(nal_wr),
      .ctxtab(ctxtab),
      .evt(fe_evt),
      .bits(bits),
      .ctxrst(ctxrst)
  );

  // Picture management
  ntv_dpb u_dpb (
      .clk(clk),
      .rst_n(rst_n),
      .evt(fe_evt),
      .recw(recw),
      .slice_res(slice_res),
      .cmpl(cmpl),
      .picdone(picdone),
      .desc_wr(dpb_wr),
      .ctxtab(ctxtab),
      .ctxrst(ctxrst)
  );

  // Macroblock syntax and record writer
  ntv_mbsyn u_mbsyn (
      .clk(clk),
      .rst_n(rst_n),
      .recw(recw),
      .bits(bits),
      .cabac(cabac),
      .slice_res(slice_res),
      .rec_wr(mbsyn_wr),
      .ring(ring),
      .picq(picq),
      .ctxtab(ctxtab),
      .ctxrst(ctxrst)
  );

  // CABAC engine
  ntv_cabac u_cabac (
      .clk(clk),
      .rst_n(rst_n),
      .cabac(cabac)
  );

  // Back end control
  ntv_bectl u_bectl (
      .clk(clk),
      .rst_n(rst_n),
      .picq(picq),
      .ring(ring),
      .rec_rd(bectl_rd),
      .ctxtab(ctxtab),
      .sync(sync),
      .recbc(recbc),
      .picdone(picdone),
      .ctxrst(ctxrst)
  );

  // Motion vector prediction
  ntv_mvp u_mvp (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .to_refc(motion_refc),
      .to_dbf(motion_dbf),
      .col_rd(mvp_rd),
      .motion_wr(mvp_wr),
      .ctxtab(ctxtab)
  );

  // Reference cache
  ntv_refc u_refc (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .motion(motion_refc),
      .ref_rd(refc_rd),
      .win(refwin),
      .ctxtab(ctxtab)
  );

  // Inter prediction
  ntv_inter u_inter (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .win(refwin),
      .pred(pred)
  );

  // Inverse transform and quantization
  ntv_itq u_itq (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .resid(resid)
  );

  // Intra prediction and reconstruction
  ntv_intra u_intra (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .pred(pred),
      .resid(resid),
      .recon(recon)
  );

  // Deblocking and write-back
  ntv_dbf u_dbf (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .recon(recon),
      .motion(motion_dbf),
      .pix_wr(dbf_wr),
      .picdone(picdone),
      .ctxtab(ctxtab)
  );

endmodule
