// ntv_intra assertions
module ntv_intra_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic pulse,
    input logic ready,
    input logic recon_wr_en,
    input logic [4:0] recon_wr_addr,
    input logic recon_wr_bank,
    input logic resid_wr_en,
    input logic resid_wr_bank,
    input logic [4:0] resid_wr_addr,
    input logic pred_wr_en,
    input logic pred_wr_bank,
    input logic bank,
    input logic row_rd_en,
    input logic [4:0] row_index,
    input logic pcm_word,
    input logic pcm_rd_en,
    input logic [7:0] pcm_wr_ptr,
    input logic [7:0] pcm_rd_ptr,
    input logic mbaff,
    input logic finish,
    input mb_addr_t mb_addr,
    input logic read_above,
    input logic read_right
);

  logic top_done;
  mb_addr_t top_addr;

  // Track the top macroblock of the open MBAFF pair
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      top_done <= 1'b0;
    end else if (finish && mbaff) begin
      top_done <= !mb_addr[0];
      top_addr <= mb_addr;
    end
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) pcm_word |-> 8'(pcm_wr_ptr + 8'd1) != pcm_rd_ptr);

  // The PCM ring has one port, and a broadcast word takes it
  a_pcm_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(pcm_word && pcm_rd_en));

  // Prediction banks: ntv_inter never writes the bank being read
  a_pred_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pred_wr_en && row_rd_en |-> pred_wr_bank == bank);

  // Residual banks: a row of the bank being loaded is written no earlier than its read,
  // which returns the old row in the same cycle
  a_resid_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      resid_wr_en && row_rd_en && resid_wr_bank == bank |-> resid_wr_addr <= row_index);

  // Residual and prediction writes follow the bank of the step
  a_resid_bank :
  assert property (@(posedge clk) disable iff (!rst_n) resid_wr_en |-> resid_wr_bank == bank);

  a_pred_wr_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pred_wr_en |-> pred_wr_bank == bank);

  // Pairs arrive whole, top macroblock first
  a_pair_bottom :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      finish && mbaff && mb_addr[0] |-> top_done && mb_addr == top_addr + 1'b1);

  a_pair_top :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      finish && mbaff && !mb_addr[0] |-> !top_done);

  // One line buffer access per cycle
  a_line_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_above && read_right));

  a_line_port :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !(read_above || read_right));

  // Reconstruction rows go to the bank of the current step, which ntv_dbf does not read
  a_recon_bank :
  assert property (@(posedge clk) disable iff (!rst_n) recon_wr_en |-> recon_wr_bank == bank);

endmodule

bind ntv_intra ntv_intra_check u_intra_check (
    .clk(clk),
    .rst_n(rst_n),
    .flush(sync.flush),
    .pulse(sync.intra_pulse),
    .ready(sync.intra_ready),
    .recon_wr_en(recon.wr_en),
    .recon_wr_addr(recon.wr_addr),
    .recon_wr_bank(recon.wr_bank),
    .resid_wr_en(resid.wr_en),
    .resid_wr_bank(resid.wr_bank),
    .resid_wr_addr(resid.wr_addr),
    .pred_wr_en(pred.wr_en),
    .pred_wr_bank(pred.wr_bank),
    .bank(bank),
    .row_rd_en(row_rd_en),
    .row_index(row_index),
    .pcm_word(pcm_word),
    .pcm_rd_en(pcm_rd_en),
    .pcm_wr_ptr(pcm_wr_ptr),
    .pcm_rd_ptr(pcm_rd_ptr),
    .mbaff(sync.pic.mbaff),
    .finish(state == S_FINISH),
    .mb_addr(rec.mb_addr),
    .read_above(loading && load_step == 5'd0),
    .read_right(loading && load_step == 5'd1)
);
