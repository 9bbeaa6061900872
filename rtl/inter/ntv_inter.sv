// Inter prediction
module ntv_inter
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.inter sync,
    ntv_recbc_if.sink recbc,
    ntv_refwin_if.sink win,
    ntv_mbbuf_if.producer pred
);

  // Placeholder outputs
  assign sync.inter_ready = '0;
  assign win.ready = '0;
  assign pred.wr_en = '0;
  assign pred.wr_addr = '0;
  assign pred.wr_data = '0;
  assign pred.wr_bank = '0;

endmodule
