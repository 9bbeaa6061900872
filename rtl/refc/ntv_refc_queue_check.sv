// Reference cache queue assertions
module ntv_refc_queue_check #(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [COUNT_W-1:0] stored
);

  // Count stays in range
  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= COUNT_W'(DEPTH));

  // The head holds until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  // Nothing is taken while full
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (stored == COUNT_W'(DEPTH)) |-> !in_ready);

  // Unused inputs
  logic unused;
  assign unused = in_valid;

endmodule

bind ntv_refc_queue ntv_refc_queue_check #(
    .DEPTH(DEPTH)
) u_queue_check (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .stored(stored)
);
