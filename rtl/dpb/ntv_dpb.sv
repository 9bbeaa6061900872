// Picture manager
module ntv_dpb
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_fe_evt_if.dpb evt,
    ntv_recw_if.source recw,
    ntv_slice_res_if.dpb slice_res,
    ntv_cmpl_if.dpb cmpl,
    ntv_picdone_if.listener picdone,
    ntv_mem_wr_if.client desc_wr,
    ntv_ctxtab_if.user ctxtab,
    ntv_ctxrst_if.dpb ctxrst
);

  // Placeholder outputs
  assign evt.ready = '0;
  assign evt.word_ready = '0;
  assign evt.poc_offset_req = '0;
  assign evt.poc_offset_index = '0;
  assign recw.valid = '0;
  assign recw.ctx = '0;
  assign recw.job = '0;
  assign recw.data = '0;
  assign recw.first = '0;
  assign recw.last = '0;
  assign slice_res.ready = '0;
  assign cmpl.pic_valid = '0;
  assign cmpl.pic = '0;
  assign cmpl.job_valid = '0;
  assign cmpl.job = '0;
  assign cmpl.status = ST_OK;
  assign cmpl.slices = '0;
  assign cmpl.bad_slices = '0;
  assign desc_wr.req_valid = '0;
  assign desc_wr.req_addr = '0;
  assign desc_wr.req_ctx = '0;
  assign desc_wr.req_job = '0;
  assign desc_wr.req_data = '0;
  assign desc_wr.req_strb = '0;
  assign desc_wr.req_last = '0;
  assign ctxrst.dpb_done = '0;

endmodule
