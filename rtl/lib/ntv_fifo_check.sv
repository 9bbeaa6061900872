// FIFO assertions
module ntv_fifo_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [COUNT_W-1:0] count
);

  // Count stays in range
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  // Held output stays put until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid);

  // Empty and full flags match the count
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid == (count != 0)) && (in_ready == (count != COUNT_W'(DEPTH))));

  // Unused inputs
  logic unused;
  assign unused = ^in_data ^ in_valid;

endmodule

bind ntv_fifo ntv_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);
