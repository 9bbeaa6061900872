// Single-bin CABAC decision reference
module ntv_cabac_bin_ref
  import ntv_cabac_pkg::*;
(
    input range_t range,
    input range_t offset,
    input logic [15:0] bits,
    input ctx_state_t ctx,
    output logic bin,
    output range_t range_next,
    output range_t offset_next,
    output logic [4:0] used
);

  // DecodeDecision and RenormD, one bit per step
  always_comb begin
    logic [31:0] row;
    logic [7:0] rlps;
    range_t rmps;
    logic [15:0] rest;
    row  = RANGE_LPS[ctx.state];
    rlps = row[8*range[7:6]+:8];
    rmps = range - RANGE_W'(rlps);
    rest = bits;
    used = '0;
    if (offset >= rmps) begin
      bin = !ctx.mps;
      offset_next = offset - rmps;
      range_next = RANGE_W'(rlps);
    end else begin
      bin = ctx.mps;
      offset_next = offset;
      range_next = rmps;
    end
    for (int shift = 0; shift < 8; shift++) begin
      if (!range_next[8]) begin
        range_next = {range_next[7:0], 1'b0};
        offset_next = {offset_next[7:0], rest[15]};
        rest = rest << 1;
        used = used + 5'd1;
      end
    end
  end

endmodule
