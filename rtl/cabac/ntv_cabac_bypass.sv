// CABAC bypass bin_values, four per cycle
module ntv_cabac_bypass
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input range_t range,
    input range_t offset,
    input logic [LANES-1:0] bits,
    output logic [LANES-1:0] bin_values,
    output range_t [LANES-1:0] offsets
);

  // Chain the compare and subtract, first bin from the top bit
  always_comb begin
    logic [RANGE_W:0] widened;
    range_t current;
    current = offset;
    for (int lane = 0; lane < LANES; lane++) begin
      widened = {current, bits[LANES-1-lane]};
      bin_values[lane] = (widened >= {1'b0, range});
      if (bin_values[lane]) begin
        widened = widened - {1'b0, range};
      end
      current = widened[RANGE_W-1:0];
      offsets[lane] = current;
    end
  end

endmodule
