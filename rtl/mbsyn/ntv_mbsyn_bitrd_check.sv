// Bit window assertions
module ntv_mbsyn_bitrd_check
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [WIN_BITS-1:0] window,
    input logic [WIN_COUNT_W-1:0] avail,
    input logic [USE_W-1:0] consume,
    input logic in_valid,
    input logic in_ready,
    input logic in_first,
    input logic in_last,
    input logic start,
    input logic flush,
    input logic [1:0] state,
    input logic first_taken,
    input logic [WIN_COUNT_W-1:0] lent,
    input logic end_lent,
    input logic lend_valid,
    input logic lend_ready,
    input logic [31:0] lend_data,
    input logic [5:0] lend_count,
    input logic lend_end,
    input logic [4:0] lend_used,
    input logic lend_release
);

  localparam logic [1:0] RD_FLUSH = 2'd3;

  // Never take more bits than the window holds
  a_consume_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    WIN_COUNT_W'(consume) + WIN_COUNT_W'(lend_used) <= avail);

  a_window_size :
  assert property (@(posedge clk) disable iff (!rst_n) avail <= WIN_COUNT_W'(WIN_BITS));

  // Bits past the count are zero, so lent words need no mask
  a_window_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (avail < WIN_COUNT_W'(WIN_BITS)) |-> ((window << avail) == '0));

  // Lent bits stay in the window, and the engine uses no more than it was lent
  a_lent_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) lent <= avail);

  a_used_lent :
  assert property (@(posedge clk) disable iff (!rst_n) WIN_COUNT_W'(lend_used) <= lent);

  a_offer_lent :
  assert property (@(posedge clk) disable iff (!rst_n) lend_valid |-> WIN_COUNT_W'(lend_count) <= lent);

  // The macroblock layer reads nothing from the window while bits are lent
  a_own_or_lent :
  assert property (@(posedge clk) disable iff (!rst_n) (consume != '0) |-> (lent == '0) && !lend_valid);

  // An offered word holds until the engine takes it or the bits come back
  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    lend_valid && !lend_ready && !lend_release && !flush && !start |=> lend_valid && $stable(
      lend_data
  ) && $stable(
      lend_count
  ) && $stable(
      lend_end
  ));

  // Words are full apart from the last one, and nothing is offered after it
  a_offer_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    lend_valid |-> (lend_count == 6'd32) || lend_end);

  a_offer_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) lend_valid && lend_end |-> end_lent);

  // A release empties the lent count at the next edge
  a_release_clears :
  assert property (@(posedge clk) disable iff (!rst_n) lend_release |=> (lent == '0) && !lend_valid);

  // A flush takes the slice's own first word and stops only at the next slice's
  a_flush_takes_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == RD_FLUSH) && in_valid && !first_taken |-> in_ready);

  a_flush_stops_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == RD_FLUSH) && in_valid && in_first && first_taken |-> !in_ready);

  // Unused word field
  logic unused;
  assign unused = in_last;

endmodule

bind ntv_mbsyn_bitrd ntv_mbsyn_bitrd_check u_bitrd_check (
    .clk(clk),
    .rst_n(rst_n),
    .window(window),
    .avail(avail),
    .consume(consume),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_first(in_first),
    .in_last(in_last),
    .start(start),
    .flush(flush),
    .state(state),
    .first_taken(first_taken),
    .lent(lent),
    .end_lent(end_lent),
    .lend_valid(lend_valid),
    .lend_ready(lend_ready),
    .lend_data(lend_data),
    .lend_count(lend_count),
    .lend_end(lend_end),
    .lend_used(lend_used),
    .lend_release(lend_release)
);
