// Inverse transform and quantization
module ntv_itq
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.itq sync,
    ntv_recbc_if.sink recbc,
    ntv_mbbuf_if.producer resid
);

  // Placeholder outputs
  assign sync.itq_ready = '0;
  assign resid.wr_en = '0;
  assign resid.wr_addr = '0;
  assign resid.wr_data = '0;
  assign resid.wr_bank = '0;

endmodule
