// CABAC two-bin decision step
module ntv_cabac_step
  import ntv_cabac_pkg::*;
(
    input range_t range,
    input range_t offset,
    input logic [15:0] bits,
    input cabac_prob_t opt0,
    input cabac_prob_t opt1_if0,
    input cabac_prob_t opt1_if1,
    input logic two_if0,
    input logic two_if1,
    input logic fuse,
    output logic bin0,
    output logic bin1,
    output logic two,
    output logic byp,
    output logic byp_bin,
    output range_t range_next,
    output range_t offset_next,
    output logic [4:0] used
);

  // One path after the first bin
  typedef struct packed {
    range_t range;
    range_t offset;
    logic [2:0] used;
  } path_t;

  // One path after its last bin
  typedef struct packed {
    logic bin1;
    logic byp;
    logic byp_bin;
    range_t range;
    range_t offset;
    logic [4:0] used;
  } tail_t;

  logic [1:0] quarter0;
  logic [RLPS_W-1:0] rlps0;
  logic [SHIFT_W-1:0] shift0;
  range_t rmps0;
  logic lps0;
  path_t mps_path;
  path_t lps_path;
  path_t path_if0;
  path_t path_if1;
  tail_t tail_if0;
  tail_t tail_if1;

  // Second bin and fused bypass bin on one path
  function automatic tail_t finish(path_t path, cabac_prob_t opt, logic decode, logic first_bin,
                                   logic fuse_on, logic [15:0] stream);
    tail_t tail;
    logic [15:0] rest;
    logic [1:0] quarter;
    logic [RLPS_W-1:0] rlps;
    logic [SHIFT_W-1:0] shift;
    range_t rmps;
    range_t diff;
    logic [24:0] shifted;
    logic lps;
    logic last_bin;
    logic [RANGE_W:0] widened;

    rest = stream << path.used;
    tail.range = path.range;
    tail.offset = path.offset;
    tail.used = {2'b00, path.used};
    tail.bin1 = 1'b0;

    // Decode the second bin
    if (decode) begin
      quarter = path.range[7:6];
      rlps = opt.rlps[quarter];
      shift = opt.shift[quarter];
      rmps = path.range - RANGE_W'(rlps);
      lps = (path.offset >= rmps);
      tail.bin1 = lps ^ opt.mps;
      if (lps) begin
        diff = path.offset - rmps;
        shifted = {diff, rest} << shift;
        tail.range = RANGE_W'({1'b0, rlps} << shift);
        tail.offset = shifted[24:16];
        rest = shifted[15:0];
        tail.used = tail.used + 5'(shift);
      end else if (!rmps[8]) begin
        tail.range = {rmps[7:0], 1'b0};
        tail.offset = {path.offset[7:0], rest[15]};
        rest = rest << 1;
        tail.used = tail.used + 5'd1;
      end else begin
        tail.range = rmps;
      end
    end

    // Decode the bypass bin after a zero
    last_bin = decode ? tail.bin1 : first_bin;
    tail.byp = fuse_on && !last_bin;
    tail.byp_bin = 1'b0;
    if (tail.byp) begin
      widened   = {tail.offset, rest[15]};
      tail.used = tail.used + 5'd1;
      if (widened >= {1'b0, tail.range}) begin
        tail.byp_bin = 1'b1;
        widened = widened - {1'b0, tail.range};
      end
      tail.offset = widened[RANGE_W-1:0];
    end
    return tail;
  endfunction

  // First bin
  assign quarter0 = range[7:6];
  assign rlps0 = opt0.rlps[quarter0];
  assign shift0 = opt0.shift[quarter0];
  assign rmps0 = range - RANGE_W'(rlps0);
  assign lps0 = (offset >= rmps0);
  assign bin0 = lps0 ^ opt0.mps;

  // Both outcomes of the first bin, ahead of the compare
  always_comb begin
    mps_path.range  = rmps0[8] ? rmps0 : {rmps0[7:0], 1'b0};
    mps_path.offset = rmps0[8] ? offset : {offset[7:0], bits[15]};
    mps_path.used   = rmps0[8] ? 3'd0 : 3'd1;
    lps_path.range  = RANGE_W'({1'b0, rlps0} << shift0);
    lps_path.offset = RANGE_W'({offset - rmps0, bits[15:9]} >> (3'd7 - shift0));
    lps_path.used   = shift0;
  end

  // Name the paths by bin value
  assign path_if0 = opt0.mps ? lps_path : mps_path;
  assign path_if1 = opt0.mps ? mps_path : lps_path;

  // Second bins on both paths
  assign tail_if0 = finish(path_if0, opt1_if0, two_if0, 1'b0, fuse, bits);
  assign tail_if1 = finish(path_if1, opt1_if1, two_if1, 1'b1, fuse, bits);

  // Select late on the first bin
  always_comb begin
    tail_t tail;
    tail = bin0 ? tail_if1 : tail_if0;
    two = bin0 ? two_if1 : two_if0;
    bin1 = tail.bin1;
    byp = tail.byp;
    byp_bin = tail.byp_bin;
    range_next = tail.range;
    offset_next = tail.offset;
    used = tail.used;
  end

endmodule
