// Motion vector predictor
module ntv_mvp_pred
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
(
    input nb_t a,
    input nb_t b,
    input nb_t c,
    input shape_e shape,
    input sref_t ref_idx,
    output mv_t mvp
);

  nb_t b_sub;
  nb_t c_sub;
  logic match_a;
  logic match_b;
  logic match_c;
  logic [1:0] match_count;

  // Median of three signed components
  function automatic logic signed [15:0] median(
      input logic signed [15:0] x, input logic signed [15:0] y, input logic signed [15:0] z);
    logic signed [15:0] low;
    logic signed [15:0] high;
    low  = (x < y) ? x : y;
    high = (x < y) ? y : x;
    if (z < low) begin
      return low;
    end else if (z > high) begin
      return high;
    end
    return z;
  endfunction

  // Substitute A when it is the only neighbour
  always_comb begin
    b_sub = b;
    c_sub = c;
    if (!b.avail && !c.avail && a.avail) begin
      b_sub = a;
      c_sub = a;
    end
  end

  assign match_a = (a.ref_idx == ref_idx);
  assign match_b = (b_sub.ref_idx == ref_idx);
  assign match_c = (c_sub.ref_idx == ref_idx);
  assign match_count = 2'(match_a) + 2'(match_b) + 2'(match_c);

  // Pick the directional, single-match or median predictor
  always_comb begin
    mvp.x = median(a.mv.x, b_sub.mv.x, c_sub.mv.x);
    mvp.y = median(a.mv.y, b_sub.mv.y, c_sub.mv.y);
    if (match_count == 2'd1) begin
      mvp = match_a ? a.mv : (match_b ? b_sub.mv : c_sub.mv);
    end
    if (shape == SHAPE_16X8_TOP && match_b) begin
      mvp = b_sub.mv;
    end else if ((shape == SHAPE_16X8_BOTTOM || shape == SHAPE_8X16_LEFT) && match_a) begin
      mvp = a.mv;
    end else if (shape == SHAPE_8X16_RIGHT && match_c) begin
      mvp = c_sub.mv;
    end
    if (shape == SHAPE_SKIP) begin
      if (!a.avail || !b.avail) begin
        mvp = '0;
      end else if (a.ref_idx == 0 && a.mv == '0) begin
        mvp = '0;
      end else if (b.ref_idx == 0 && b.mv == '0) begin
        mvp = '0;
      end
    end
  end

  // Availability of the substitutes is not looked at again
  logic unused;
  assign unused = b_sub.avail ^ c_sub.avail;

endmodule
