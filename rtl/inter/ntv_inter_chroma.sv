// Chroma eighth-sample interpolation of one 4x4 block of both components
module ntv_inter_chroma (
    input logic clk,
    input logic [4:0][4:0][1:0][7:0] window,  // pairs, Cb in component 0
    input logic [2:0] xfrac,
    input logic [2:0] yfrac,
    output logic [1:0][3:0][3:0][7:0] pred
);

  localparam int unsigned SUM_W = 15;

  logic [6:0] weight_a;
  logic [6:0] weight_b;
  logic [6:0] weight_c;
  logic [6:0] weight_d;

  // Bilinear weights
  assign weight_a = 7'(4'd8 - 4'(xfrac)) * 7'(4'd8 - 4'(yfrac));
  assign weight_b = 7'(xfrac) * 7'(4'd8 - 4'(yfrac));
  assign weight_c = 7'(4'd8 - 4'(xfrac)) * 7'(yfrac);
  assign weight_d = 7'(xfrac) * 7'(yfrac);

  logic [1:0][3:0][3:0][7:0] result;

  always_comb begin
    logic [SUM_W-1:0] sum;
    for (int c = 0; c < 2; c++) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          sum = SUM_W'(weight_a) * SUM_W'(window[y][x][c]) + SUM_W'(weight_b) * SUM_W'(window[y][x+1][c])
              + SUM_W'(weight_c) * SUM_W'(window[y+1][x][c])
              + SUM_W'(weight_d) * SUM_W'(window[y+1][x+1][c]) + SUM_W'(32);
          result[c][y][x] = 8'(sum >> 6);
        end
      end
    end
  end

  // Match the two-cycle latency of the luma filter
  logic [1:0][3:0][3:0][7:0] result_q;
  always_ff @(posedge clk) begin
    result_q <= result;
    pred <= result_q;
  end

endmodule
