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
    input logic in_ready
);

  // Never take more bits than the window holds
  a_consume_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) WIN_COUNT_W'(consume) <= avail);

  a_window_size :
  assert property (@(posedge clk) disable iff (!rst_n) avail <= WIN_COUNT_W'(WIN_BITS));

  // Bits past the count are zero, because the CABAC engine reads its window unmasked
  a_window_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (avail < WIN_COUNT_W'(WIN_BITS)) |-> ((window << avail) == '0));

  // Unused handshake half
  logic unused;
  assign unused = in_valid ^ in_ready;

endmodule

bind ntv_mbsyn_bitrd ntv_mbsyn_bitrd_check u_bitrd_check (
    .clk(clk),
    .rst_n(rst_n),
    .window(window),
    .avail(avail),
    .consume(consume),
    .in_valid(in_valid),
    .in_ready(in_ready)
);
