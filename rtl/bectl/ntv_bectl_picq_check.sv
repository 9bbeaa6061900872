// Picture queue assertions
module ntv_bectl_picq_check
  import ntv_pkg::*;
#(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input picq_entry_t push_entry,
    input logic be_busy,
    input logic [DEPTH-1:0] entry_valid,
    input picq_entry_t [DEPTH-1:0] entry,
    input logic [COUNT_W-1:0] count,
    input logic take,
    input logic drop,
    input ctx_t drop_ctx
);

  // A push never finds the queue full
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_ready |-> (count < COUNT_W'(DEPTH)));

  // The front end is at most one picture ahead of the back end
  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count + COUNT_W'(be_busy)) <= COUNT_W'(DEPTH));

  // A refused push always waits behind an older picture
  a_refusal_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && !push_ready |-> be_busy || (count != '0));

  // No push is refused for ever. Start the check on the first cycle of a refusal only, because
  // each started attempt of s_eventually runs as its own simulator process. The simulator also
  // declares a counter for it that hides another of the same name, so that warning is waived.
  logic refused;
  logic refused_q;

  assign refused = push_valid && !push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= refused;
    end
  end

  /* verilator lint_off VARHIDDEN */
  a_push_served :
  assert property (@(posedge clk) disable iff (!rst_n)
    refused && !refused_q |-> s_eventually push_ready);
  /* verilator lint_on VARHIDDEN */

  // Entries fill from the head
  a_packed :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid[1] |-> entry_valid[0]);

  // Only the head is taken
  a_take_head :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> entry_valid[0]);

  // The head is never taken while the back end holds a picture
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !be_busy);

  // An entry that is neither taken nor fenced stays in order
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid[0] && !take && !(drop && (entry[0].ctx == drop_ctx))
    |=> entry_valid[0] && (entry[0] == $past(
      entry[0]
  )));

  a_next_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    entry_valid[1] && (take || (drop && (entry[0].ctx == drop_ctx)))
    && !(drop && (entry[1].ctx == drop_ctx))
    |=> entry_valid[0] && (entry[0] == $past(
      entry[1]
  )));

  // A fenced context leaves nothing queued
  a_fence_empties :
  assert property (@(posedge clk) disable iff (!rst_n) drop && $past(
      drop
  ) && (drop_ctx == $past(
      drop_ctx
  )) && $past(
      rst_n
  ) |-> !(entry_valid[0] && (entry[0].ctx == drop_ctx)) &&
      !(entry_valid[1] && (entry[1].ctx == drop_ctx)));

  // Nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !push_ready);

  // Unused inputs
  logic unused;
  assign unused = ^push_entry;

endmodule

bind ntv_bectl_picq ntv_bectl_picq_check #(
    .DEPTH(DEPTH)
) u_picq_check (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(picq.valid),
    .push_ready(picq.ready),
    .push_entry(picq.entry),
    .be_busy(be_busy),
    .entry_valid(entry_valid),
    .entry(entry),
    .count(count),
    .take(take),
    .drop(drop),
    .drop_ctx(drop_ctx)
);
