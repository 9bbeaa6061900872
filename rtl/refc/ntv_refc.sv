// Reference cache
module ntv_refc
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.stage sync,
    ntv_recbc_if.sink recbc,
    ntv_motion_if.sink motion,
    ntv_mem_rd_if.client ref_rd,
    ntv_refwin_if.source win,
    ntv_ctxtab_if.user ctxtab
);

  // Placeholder outputs
  assign motion.ready = '0;
  assign ref_rd.req_valid = '0;
  assign ref_rd.req_addr = '0;
  assign ref_rd.req_ctx = '0;
  assign ref_rd.req_job = '0;
  assign win.valid = '0;
  assign win.chroma = '0;
  assign win.list = '0;
  assign win.block = '0;
  assign win.width4 = '0;
  assign win.height4 = '0;
  assign win.mv = '0;
  assign win.row = '0;
  assign win.last = '0;
  assign win.last_of_mb = '0;
  assign win.samples = '0;

endmodule
