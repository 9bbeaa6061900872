// Two-bin step against two single-bin steps
module ntv_cabac_step_formal
  import ntv_cabac_pkg::*;
(
    input logic clk,
    input range_t range,
    input range_t offset,
    input logic [15:0] bits,
    input ctx_state_t ctx0,
    input ctx_state_t ctx1_if0,
    input ctx_state_t ctx1_if1,
    input logic two_if0,
    input logic two_if1,
    input logic fuse
);

  cabac_opt_t opt0;
  cabac_opt_t opt1_if0;
  cabac_opt_t opt1_if1;
  logic bin0;
  logic bin1;
  logic two;
  logic byp;
  logic byp_bin;
  range_t range_next;
  range_t offset_next;
  logic [4:0] used;

  assign opt0 = make_opt(ctx0);
  assign opt1_if0 = make_opt(ctx1_if0);
  assign opt1_if1 = make_opt(ctx1_if1);

  ntv_cabac_step u_step (
      .range(range),
      .offset(offset),
      .bits(bits),
      .opt0(opt0.prob),
      .opt1_if0(opt1_if0.prob),
      .opt1_if1(opt1_if1.prob),
      .two_if0(two_if0),
      .two_if1(two_if1),
      .fuse(fuse),
      .bin0(bin0),
      .bin1(bin1),
      .two(two),
      .byp(byp),
      .byp_bin(byp_bin),
      .range_next(range_next),
      .offset_next(offset_next),
      .used(used)
  );

  // First single step
  logic ref_bin0;
  range_t ref_range0;
  range_t ref_offset0;
  logic [4:0] ref_used0;

  ntv_cabac_bin_ref u_first (
      .range(range),
      .offset(offset),
      .bits(bits),
      .ctx(ctx0),
      .bin(ref_bin0),
      .range_next(ref_range0),
      .offset_next(ref_offset0),
      .used(ref_used0)
  );

  // Second single step on the context the first bin selects
  logic ref_two;
  logic ref_bin1;
  range_t ref_range1;
  range_t ref_offset1;
  logic [4:0] ref_used1;

  assign ref_two = ref_bin0 ? two_if1 : two_if0;

  ntv_cabac_bin_ref u_second (
      .range(ref_range0),
      .offset(ref_offset0),
      .bits(bits << ref_used0),
      .ctx(ref_bin0 ? ctx1_if1 : ctx1_if0),
      .bin(ref_bin1),
      .range_next(ref_range1),
      .offset_next(ref_offset1),
      .used(ref_used1)
  );

  // Bypass bin after a closing zero
  logic ref_last;
  logic ref_byp;
  logic ref_byp_bin;
  range_t ref_range;
  range_t ref_offset;
  logic [4:0] ref_used;

  always_comb begin
    logic [ 9:0] widened;
    logic [15:0] rest;
    ref_range = ref_two ? ref_range1 : ref_range0;
    ref_offset = ref_two ? ref_offset1 : ref_offset0;
    ref_used = ref_two ? ref_used0 + ref_used1 : ref_used0;
    ref_last = ref_two ? ref_bin1 : ref_bin0;
    ref_byp = fuse && !ref_last;
    ref_byp_bin = 1'b0;
    rest = bits << ref_used;
    if (ref_byp) begin
      widened = {ref_offset, rest[15]};
      ref_byp_bin = (widened >= {1'b0, ref_range});
      if (ref_byp_bin) widened = widened - {1'b0, ref_range};
      ref_offset = widened[8:0];
      ref_used   = ref_used + 5'd1;
    end
  end

  // Four bypass bins from the same state
  logic   [3:0] byp_bins;
  range_t [3:0] byp_offsets;

  ntv_cabac_bypass #(
      .LANES(4)
  ) u_bypass (
      .range(range),
      .offset(offset),
      .bits(bits[15:12]),
      .bin_values(byp_bins),
      .offsets(byp_offsets)
  );

  // Legal engine state and context states
  logic legal;
  assign legal = (range >= 9'd256) && (range <= 9'd510) && (offset < range) &&
      (ctx0.state <= 6'd62) && (ctx1_if0.state <= 6'd62) && (ctx1_if1.state <= 6'd62);

  // Same outcome as two single-bin steps, and legal state after the step
  a_legal :
  assume property (@(posedge clk) legal);
  a_bin0 :
  assert property (@(posedge clk) bin0 == ref_bin0);
  a_two :
  assert property (@(posedge clk) two == ref_two);
  a_bin1 :
  assert property (@(posedge clk) !two || (bin1 == ref_bin1));
  a_byp :
  assert property (@(posedge clk) byp == ref_byp);
  a_byp_bin :
  assert property (@(posedge clk) !byp || (byp_bin == ref_byp_bin));
  a_range :
  assert property (@(posedge clk) range_next == ref_range);
  a_offset :
  assert property (@(posedge clk) offset_next == ref_offset);
  a_used :
  assert property (@(posedge clk) used == ref_used);
  a_range_floor :
  assert property (@(posedge clk) range_next >= 9'd256);
  a_offset_below :
  assert property (@(posedge clk) offset_next < range_next);
  a_bypass_offsets :
  assert property (@(posedge clk)
    (byp_offsets[0] < range) && (byp_offsets[1] < range) &&
    (byp_offsets[2] < range) && (byp_offsets[3] < range));

endmodule
