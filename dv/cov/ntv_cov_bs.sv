// Boundary strength values one cycle after each start
module ntv_cov_bs
  import ntv_pkg::*;
(
    input logic clk,
    input logic start,
    input logic [15:0][2:0] bs_left,
    input logic [3:0][3:0][2:0] bs_v,
    input logic [1:0][3:0][2:0] bs_top,
    input logic [3:0][3:0][2:0] bs_h
);

  localparam int unsigned STRENGTHS = 5;

  logic started;
  logic [STRENGTHS-1:0] seen;

  always_ff @(posedge clk) started <= start;

  always_comb begin
    seen = '0;
    for (int index = 0; index < 16; index++) begin
      for (int value = 0; value < STRENGTHS; value++) begin
        if (bs_left[index] == 3'(value)) seen[value] = 1'b1;
        if (bs_v[index/4][index%4] == 3'(value)) seen[value] = 1'b1;
        if (bs_h[index/4][index%4] == 3'(value)) seen[value] = 1'b1;
        if ((index < 8) && (bs_top[index/4][index%4] == 3'(value))) seen[value] = 1'b1;
      end
    end
  end

  // Name every value, because Verilator merges the cover points of a generate loop
  c_bs_0 :
  cover property (@(posedge clk) started && seen[0]);
  c_bs_1 :
  cover property (@(posedge clk) started && seen[1]);
  c_bs_2 :
  cover property (@(posedge clk) started && seen[2]);
  c_bs_3 :
  cover property (@(posedge clk) started && seen[3]);
  c_bs_4 :
  cover property (@(posedge clk) started && seen[4]);

endmodule
