// Registers, rings and stream DMA
module ntv_host
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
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
    output logic irq,
    ntv_mem_rd_if.client cmd_rd,
    ntv_mem_rd_if.client dma_rd,
    ntv_mem_wr_if.client cpl_wr,
    ntv_ctxtab_if.host ctxtab,
    ntv_memstat_if.host memstat,
    ntv_stream_if.source stream,
    ntv_cmpl_if.host cmpl,
    ntv_ctxrst_if.host ctxrst
);

  // Placeholder outputs
  assign cmd_rd.req_valid = '0;
  assign cmd_rd.req_addr = '0;
  assign cmd_rd.req_ctx = '0;
  assign cmd_rd.req_job = '0;
  assign dma_rd.req_valid = '0;
  assign dma_rd.req_addr = '0;
  assign dma_rd.req_ctx = '0;
  assign dma_rd.req_job = '0;
  assign cpl_wr.req_valid = '0;
  assign cpl_wr.req_addr = '0;
  assign cpl_wr.req_ctx = '0;
  assign cpl_wr.req_job = '0;
  assign cpl_wr.req_data = '0;
  assign cpl_wr.req_strb = '0;
  assign cpl_wr.req_last = '0;
  assign ctxtab.entry = '0;
  assign ctxtab.cpl_base = '0;
  assign ctxtab.cpl_bytes = '0;
  assign memstat.hold = '0;
  assign stream.valid = '0;
  assign stream.is_job = '0;
  assign stream.job = '0;
  assign stream.data = '0;
  assign stream.bytes = '0;
  assign stream.last = '0;
  assign cmpl.pic_ready = '0;
  assign cmpl.pic_done = '0;
  assign cmpl.job_ready = '0;
  assign ctxrst.req = '0;
  assign ctxrst.ctx = '0;
  assign s_axil_awready = '0;
  assign s_axil_wready = '0;
  assign s_axil_bvalid = '0;
  assign s_axil_bresp = '0;
  assign s_axil_arready = '0;
  assign s_axil_rvalid = '0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign irq = '0;

endmodule
