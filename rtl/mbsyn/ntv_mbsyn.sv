// Macroblock syntax decoder
module ntv_mbsyn
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_recw_if.sink recw,
    ntv_bits_if.sink bits,
    ntv_cabac_if.mbsyn cabac,
    ntv_slice_res_if.mbsyn slice_res,
    ntv_mem_wr_if.client rec_wr,
    ntv_ring_if.fe ring,
    ntv_picq_if.source picq,
    ntv_ctxtab_if.user ctxtab,
    ntv_ctxrst_if.mbsyn ctxrst
);

  // Placeholder outputs
  assign recw.ready = '0;
  assign bits.ready = '0;
  assign cabac.init_valid = '0;
  assign cabac.init_slice_type = SLICE_P;
  assign cabac.init_idc = '0;
  assign cabac.init_qp = '0;
  assign cabac.init_engine_only = '0;
  assign cabac.mb_start = '0;
  assign cabac.req_valid = '0;
  assign cabac.req_op = CABAC_DECISION;
  assign cabac.req_ctx0 = '0;
  assign cabac.req_ctx1_if0 = '0;
  assign cabac.req_ctx1_if1 = '0;
  assign cabac.req_two_if0 = '0;
  assign cabac.req_two_if1 = '0;
  assign cabac.req_count = '0;
  assign cabac.req_block_cat = '0;
  assign cabac.req_max_coef = '0;
  assign cabac.req_field = '0;
  assign cabac.coef_ready = '0;
  assign cabac.window = '0;
  assign cabac.window_count = '0;
  assign cabac.window_end = '0;
  assign slice_res.valid = '0;
  assign slice_res.result = '0;
  assign rec_wr.req_valid = '0;
  assign rec_wr.req_addr = '0;
  assign rec_wr.req_ctx = '0;
  assign rec_wr.req_job = '0;
  assign rec_wr.req_data = '0;
  assign rec_wr.req_strb = '0;
  assign rec_wr.req_last = '0;
  assign ring.wr_ptr = '0;
  assign picq.valid = '0;
  assign picq.entry = '0;
  assign ctxrst.mbsyn_done = '0;

endmodule
