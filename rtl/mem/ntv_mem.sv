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

  // Placeholder outputs
  assign host_cmd_rd.req_ready = '0;
  assign host_cmd_rd.rsp_valid = '0;
  assign host_cmd_rd.rsp_data = '0;
  assign host_cmd_rd.rsp_last = '0;
  assign host_cmd_rd.rsp_err = '0;
  assign host_dma_rd.req_ready = '0;
  assign host_dma_rd.rsp_valid = '0;
  assign host_dma_rd.rsp_data = '0;
  assign host_dma_rd.rsp_last = '0;
  assign host_dma_rd.rsp_err = '0;
  assign nal_rd.req_ready = '0;
  assign nal_rd.rsp_valid = '0;
  assign nal_rd.rsp_data = '0;
  assign nal_rd.rsp_last = '0;
  assign nal_rd.rsp_err = '0;
  assign bectl_rd.req_ready = '0;
  assign bectl_rd.rsp_valid = '0;
  assign bectl_rd.rsp_data = '0;
  assign bectl_rd.rsp_last = '0;
  assign bectl_rd.rsp_err = '0;
  assign mvp_rd.req_ready = '0;
  assign mvp_rd.rsp_valid = '0;
  assign mvp_rd.rsp_data = '0;
  assign mvp_rd.rsp_last = '0;
  assign mvp_rd.rsp_err = '0;
  assign refc_rd.req_ready = '0;
  assign refc_rd.rsp_valid = '0;
  assign refc_rd.rsp_data = '0;
  assign refc_rd.rsp_last = '0;
  assign refc_rd.rsp_err = '0;
  assign host_cpl_wr.req_ready = '0;
  assign host_cpl_wr.rsp_valid = '0;
  assign host_cpl_wr.rsp_err = '0;
  assign nal_wr.req_ready = '0;
  assign nal_wr.rsp_valid = '0;
  assign nal_wr.rsp_err = '0;
  assign mbsyn_wr.req_ready = '0;
  assign mbsyn_wr.rsp_valid = '0;
  assign mbsyn_wr.rsp_err = '0;
  assign mvp_wr.req_ready = '0;
  assign mvp_wr.rsp_valid = '0;
  assign mvp_wr.rsp_err = '0;
  assign dbf_wr.req_ready = '0;
  assign dbf_wr.rsp_valid = '0;
  assign dbf_wr.rsp_err = '0;
  assign dpb_wr.req_ready = '0;
  assign dpb_wr.rsp_valid = '0;
  assign dpb_wr.rsp_err = '0;
  assign memstat.err_valid = '0;
  assign memstat.err_ctx = '0;
  assign memstat.err_job = '0;
  assign memstat.err_write = '0;
  assign memstat.err_host = '0;
  assign memstat.guard_fault = '0;
  assign memstat.job_busy = '0;
  assign memstat.ctx_busy = '0;
  assign memstat.idle = '0;
  assign m_axi_awvalid = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_wvalid = '0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = '0;
  assign m_axi_bready = '0;
  assign m_axi_arvalid = '0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_rready = '0;

endmodule
