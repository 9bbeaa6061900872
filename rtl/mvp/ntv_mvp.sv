// Motion vector prediction
module ntv_mvp
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.mvp sync,
    ntv_recbc_if.sink recbc,
    ntv_motion_if.source to_refc,
    ntv_motion_if.source to_dbf,
    ntv_mem_rd_if.client col_rd,
    ntv_mem_wr_if.client motion_wr,
    ntv_ctxtab_if.user ctxtab
);

  // Placeholder outputs
  assign sync.mvp_ready = '0;
  assign to_refc.valid = '0;
  assign to_refc.motion = '0;
  assign to_dbf.valid = '0;
  assign to_dbf.motion = '0;
  assign col_rd.req_valid = '0;
  assign col_rd.req_addr = '0;
  assign col_rd.req_ctx = '0;
  assign col_rd.req_job = '0;
  assign motion_wr.req_valid = '0;
  assign motion_wr.req_addr = '0;
  assign motion_wr.req_ctx = '0;
  assign motion_wr.req_job = '0;
  assign motion_wr.req_data = '0;
  assign motion_wr.req_strb = '0;
  assign motion_wr.req_last = '0;

endmodule
