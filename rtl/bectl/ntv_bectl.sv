// Back end control
module ntv_bectl
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_picq_if.sink picq,
    ntv_ring_if.be ring,
    ntv_mem_rd_if.client rec_rd,
    ntv_ctxtab_if.user ctxtab,
    ntv_sync_if.ctl sync,
    ntv_recbc_if.source recbc,
    ntv_picdone_if.listener picdone,
    ntv_ctxrst_if.bectl ctxrst
);

  // Placeholder outputs
  assign picq.ready = '0;
  assign ring.rd_ptr = '0;
  assign rec_rd.req_valid = '0;
  assign rec_rd.req_addr = '0;
  assign rec_rd.req_ctx = '0;
  assign rec_rd.req_job = '0;
  assign sync.pic_start = '0;
  assign sync.pic = '0;
  assign sync.pulse = '0;
  assign sync.step_valid = '0;
  assign sync.step_ctrl = '0;
  assign sync.flush = '0;
  assign recbc.valid = '0;
  assign recbc.kind = BC_PIC;
  assign recbc.index = '0;
  assign recbc.slice_slot = '0;
  assign recbc.data = '0;
  assign recbc.last = '0;
  assign ctxrst.be_done = '0;

endmodule
