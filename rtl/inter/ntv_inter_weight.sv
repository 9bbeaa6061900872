// Weighted sample prediction of one block
module ntv_inter_weight
  import ntv_inter_pkg::*;
(
    input logic clk,
    input logic [LANES-1:0][7:0] own,  // the block's own list
    input logic [LANES-1:0][7:0] other,  // list 0 copy, weighted by zero unless bi-predicted
    input window_weight_t weight,
    output logic [LANES-1:0][7:0] result  // one cycle later
);

  localparam int unsigned SUM_W = 19;

  typedef logic signed [SUM_W-1:0] sum_t;

  // Multiply and add the rounding term. Lanes 0 to 15 take plane 0 and lanes 16 to 31 plane 1.
  sum_t [LANES-1:0] sum;
  logic [SHIFT_W-1:0] shift;
  weight_t [1:0] offset;
  sum_t rounding;

  assign rounding = (weight.shift == '0) ? '0 : sum_t'(1) <<< (weight.shift - 1'b1);

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      sum[i] <= sum_t'($signed({1'b0, own[i]})) * sum_t'(weight.plane[i/16].own) +
          sum_t'($signed({1'b0, other[i]})) * sum_t'(weight.plane[i/16].other) + rounding;
    end
    shift <= weight.shift;
    offset[0] <= weight.plane[0].offset;
    offset[1] <= weight.plane[1].offset;
  end

  // Shift, add the offset and clip
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sum_t value;
      value = (sum[i] >>> shift) + sum_t'(offset[i/16]);
      if (value < 0) begin
        result[i] = 8'd0;
      end else if (value > sum_t'(255)) begin
        result[i] = 8'd255;
      end else begin
        result[i] = value[7:0];
      end
    end
  end

endmodule
