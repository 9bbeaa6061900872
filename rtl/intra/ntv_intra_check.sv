// ntv_intra assertions
module ntv_intra_check (
    input logic clk,
    input logic rst_n,
    input logic pulse,
    input logic ready,
    input logic recon_wr_en,
    input logic [4:0] recon_wr_addr,
    input logic resid_wr_en,
    input logic [4:0] resid_wr_addr,
    input logic pcm_word,
    input logic [6:0] pcm_wr_ptr,
    input logic [6:0] pcm_rd_ptr
);

  // Pulses only come while the stage is ready
  a_pulse_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |-> ready);

  // Ready drops during reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !ready);

  // Rows stay inside the buffers
  a_recon_row :
  assert property (@(posedge clk) disable iff (!rst_n) recon_wr_en |-> recon_wr_addr < 5'd24);

  a_resid_row :
  assert property (@(posedge clk) disable iff (!rst_n) resid_wr_en |-> resid_wr_addr < 5'd24);

  // No row is written once ready is back
  a_no_write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !recon_wr_en);

  // PCM ring never overruns its reader
  a_pcm_room :
  assert property (@(posedge clk) disable iff (!rst_n) pcm_word |-> 7'(pcm_wr_ptr + 7'd1) != pcm_rd_ptr);

endmodule

bind ntv_intra ntv_intra_check u_intra_check (
    .clk(clk),
    .rst_n(rst_n),
    .pulse(sync.pulse),
    .ready(sync.intra_ready),
    .recon_wr_en(recon.wr_en),
    .recon_wr_addr(recon.wr_addr),
    .resid_wr_en(resid.wr_en),
    .resid_wr_addr(resid.wr_addr),
    .pcm_word(pcm_word),
    .pcm_wr_ptr(pcm_wr_ptr),
    .pcm_rd_ptr(pcm_rd_ptr)
);
