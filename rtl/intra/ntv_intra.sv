// Intra prediction and reconstruction
module ntv_intra
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.intra sync,
    ntv_recbc_if.sink recbc,
    ntv_mbbuf_if.consumer pred,
    ntv_mbbuf_if.consumer resid,
    ntv_mbbuf_if.producer recon
);

  // Placeholder outputs
  assign sync.intra_ready = '0;
  assign recon.wr_en = '0;
  assign recon.wr_addr = '0;
  assign recon.wr_data = '0;
  assign recon.wr_bank = '0;

endmodule
