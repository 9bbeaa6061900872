// Deblocking filter
module ntv_dbf
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.dbf sync,
    ntv_recbc_if.sink recbc,
    ntv_mbbuf_if.consumer recon,
    ntv_motion_if.sink motion,
    ntv_mem_wr_if.client pix_wr,
    ntv_picdone_if.source picdone,
    ntv_ctxtab_if.user ctxtab
);

  // Placeholder outputs
  assign sync.dbf_ready = '0;
  assign motion.ready = '0;
  assign pix_wr.req_valid = '0;
  assign pix_wr.req_addr = '0;
  assign pix_wr.req_ctx = '0;
  assign pix_wr.req_job = '0;
  assign pix_wr.req_data = '0;
  assign pix_wr.req_strb = '0;
  assign pix_wr.req_last = '0;
  assign picdone.valid = '0;
  assign picdone.info = '0;

endmodule
