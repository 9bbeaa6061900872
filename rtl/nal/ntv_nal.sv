// NAL parser
module ntv_nal
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_stream_if.sink stream,
    ntv_mem_rd_if.client ps_rd,
    ntv_mem_wr_if.client ps_wr,
    ntv_ctxtab_if.user ctxtab,
    ntv_fe_evt_if.nal evt,
    ntv_bits_if.source bits,
    ntv_ctxrst_if.nal ctxrst
);

  // Placeholder outputs
  assign stream.ready = '0;
  assign ps_rd.req_valid = '0;
  assign ps_rd.req_addr = '0;
  assign ps_rd.req_ctx = '0;
  assign ps_rd.req_job = '0;
  assign ps_wr.req_valid = '0;
  assign ps_wr.req_addr = '0;
  assign ps_wr.req_ctx = '0;
  assign ps_wr.req_job = '0;
  assign ps_wr.req_data = '0;
  assign ps_wr.req_strb = '0;
  assign ps_wr.req_last = '0;
  assign evt.valid = '0;
  assign evt.kind = FE_EVT_JOB_START;
  assign evt.job = '0;
  assign evt.slice = '0;
  assign evt.slice_rec = '0;
  assign evt.bad = '0;
  assign evt.word_valid = '0;
  assign evt.word_index = '0;
  assign evt.word_data = '0;
  assign evt.poc_offset = '0;
  assign bits.valid = '0;
  assign bits.data = '0;
  assign bits.count = '0;
  assign bits.first = '0;
  assign bits.phase = '0;
  assign bits.last = '0;
  assign ctxrst.nal_done = '0;

endmodule
