// Inter prediction assertions
module ntv_inter_check
  import ntv_pkg::*;
  import ntv_inter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic win_valid,
    input logic win_ready,
    input logic win_last,
    input logic win_last_of_mb,
    input logic [4:0] win_row,
    input logic entering_valid,
    input logic pulse,
    input logic inter_ready,
    input logic wr_en,
    input logic wr_bank,
    input logic bank,
    input logic flush,
    input logic weight_valid,
    input logic [PARAM_INDEX_W-1:0] weight_index,
    input logic done_valid,
    input logic done_window_last,
    input logic [PARAM_INDEX_W-1:0] done_index
);

  // Windows whose weights are in the ring and not yet used up
  logic [PARAM_SLOTS-1:0] weight_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      weight_ready <= '0;
    end else begin
      for (int i = 0; i < PARAM_SLOTS; i++) begin
        if (weight_valid && weight_index == PARAM_INDEX_W'(i)) begin
          weight_ready[i] <= 1'b1;
        end else if (done_valid && done_window_last && done_index == PARAM_INDEX_W'(i)) begin
          weight_ready[i] <= 1'b0;
        end
      end
    end
  end

  // Weights are ready when a block reaches the weighting stage, and never overwritten early
  a_weight_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) done_valid |-> weight_ready[done_index]);

  a_weight_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      weight_valid |-> !weight_ready[weight_index]);

  // A window beat holds until taken. A flush clears ntv_refc and ntv_inter on the same edge, so
  // a beat that waits in the flush cycle is dropped on both sides.
  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid && !win_ready && !flush |=> win_valid);

  // The last beat of a macroblock is the last beat of a window
  a_last_of_mb :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid && win_last_of_mb |-> win_last);

  // Window rows start on a beat boundary inside the 21-row window
  a_win_row :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> win_row inside {5'd0, 5'd9, 5'd18});

  // Nothing is taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !win_ready && !inter_ready);

  // Prediction goes to the bank of the current step
  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (wr_bank == bank));

  // Ready drops after a pulse into a valid step
  a_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n) pulse && entering_valid |=> !inter_ready);

endmodule

bind ntv_inter ntv_inter_check u_inter_check (
    .clk(clk),
    .rst_n(rst_n),
    .win_valid(win.valid),
    .win_ready(win.ready),
    .win_last(win.last),
    .win_last_of_mb(win.last_of_mb),
    .win_row(win.row),
    .entering_valid(sync.step_valid[3]),
    .pulse(sync.inter_pulse),
    .inter_ready(sync.inter_ready),
    .wr_en(pred.wr_en),
    .wr_bank(pred.wr_bank),
    .bank(bank),
    .flush(sync.flush),
    .weight_valid(weight_valid),
    .weight_index(weight_index),
    .done_valid(done_valid),
    .done_window_last(done_info.window_last),
    .done_index(done_info.param_index)
);
