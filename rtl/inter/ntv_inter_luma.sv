// Luma quarter-sample interpolation of one 4x4 block
module ntv_inter_luma (
    input logic clk,
    input logic [8:0][8:0][7:0] window,  // rows and columns -2 to 6 around the block
    input logic [1:0] xfrac,
    input logic [1:0] yfrac,
    output logic [3:0][3:0][7:0] pred
);

  localparam int unsigned TAP_W = 16;
  localparam int unsigned CENTER_W = 21;

  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic signed [CENTER_W-1:0] center_t;

  // Six-tap filter
  function automatic tap_t tap6(input logic [7:0] s0, input logic [7:0] s1, input logic [7:0] s2,
                                input logic [7:0] s3, input logic [7:0] s4, input logic [7:0] s5);
    tap_t sum;
    sum = tap_t'({8'd0, s0}) - 5 * tap_t'({8'd0, s1}) + 20 * tap_t'({8'd0, s2})
        + 20 * tap_t'({8'd0, s3}) - 5 * tap_t'({8'd0, s4}) + tap_t'({8'd0, s5});
    return sum;
  endfunction

  function automatic center_t tap6_wide(input tap_t s0, input tap_t s1, input tap_t s2,
                                        input tap_t s3, input tap_t s4, input tap_t s5);
    center_t sum;
    sum = center_t'(s0) - 5 * center_t'(s1) + 20 * center_t'(s2) + 20 * center_t'(s3)
        - 5 * center_t'(s4) + center_t'(s5);
    return sum;
  endfunction

  // Round, shift and clip to a sample
  function automatic logic [7:0] clip_half(input tap_t value);
    tap_t rounded;
    rounded = (value + tap_t'(16)) >>> 5;
    if (rounded < 0) return 8'd0;
    if (rounded > 255) return 8'd255;
    return rounded[7:0];
  endfunction

  function automatic logic [7:0] clip_center(input center_t value);
    center_t rounded;
    rounded = (value + center_t'(512)) >>> 10;
    if (rounded < 0) return 8'd0;
    if (rounded > 255) return 8'd255;
    return rounded[7:0];
  endfunction

  function automatic logic [7:0] average(input logic [7:0] a, input logic [7:0] b);
    return 8'(({1'b0, a} + {1'b0, b} + 9'd1) >> 1);
  endfunction

  // First stage: horizontal taps on every row, vertical taps on every column
  tap_t [8:0][3:0] horizontal;
  tap_t [3:0][4:0] vertical;
  logic [4:0][4:0][7:0] full;
  tap_t [8:0][3:0] horizontal_q;
  tap_t [3:0][4:0] vertical_q;
  logic [4:0][4:0][7:0] full_q;
  logic [1:0] xfrac_q;
  logic [1:0] yfrac_q;

  always_comb begin
    for (int r = 0; r < 9; r++) begin
      for (int x = 0; x < 4; x++) begin
        horizontal[r][x] = tap6(
          window[r][x],
          window[r][x+1],
          window[r][x+2],
          window[r][x+3],
          window[r][x+4],
          window[r][x+5]
        );
      end
    end
    for (int y = 0; y < 4; y++) begin
      for (int c = 0; c < 5; c++) begin
        vertical[y][c] = tap6(
          window[y][c+2],
          window[y+1][c+2],
          window[y+2][c+2],
          window[y+3][c+2],
          window[y+4][c+2],
          window[y+5][c+2]
        );
      end
    end
    for (int y = 0; y < 5; y++) begin
      for (int x = 0; x < 5; x++) begin
        full[y][x] = window[y+2][x+2];
      end
    end
  end

  always_ff @(posedge clk) begin
    horizontal_q <= horizontal;
    vertical_q <= vertical;
    full_q <= full;
    xfrac_q <= xfrac;
    yfrac_q <= yfrac;
  end

  // Second stage: centre taps and the quarter-sample averages
  logic [3:0][3:0][7:0] pred_next;

  always_ff @(posedge clk) begin
    pred <= pred_next;
  end

  always_comb begin
    logic [7:0] g, h_right, m_below, b, s, h, m, j;
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        g = full_q[y][x];
        h_right = full_q[y][x+1];
        m_below = full_q[y+1][x];
        b = clip_half(horizontal_q[y+2][x]);
        s = clip_half(horizontal_q[y+3][x]);
        h = clip_half(vertical_q[y][x]);
        m = clip_half(vertical_q[y][x+1]);
        j = clip_center(
          tap6_wide(
            horizontal_q[y][x],
            horizontal_q[y+1][x],
            horizontal_q[y+2][x],
            horizontal_q[y+3][x],
            horizontal_q[y+4][x],
            horizontal_q[y+5][x])
        );
        unique case ({
          yfrac_q, xfrac_q
        })
          4'b00_00: pred_next[y][x] = g;
          4'b00_01: pred_next[y][x] = average(g, b);
          4'b00_10: pred_next[y][x] = b;
          4'b00_11: pred_next[y][x] = average(h_right, b);
          4'b01_00: pred_next[y][x] = average(g, h);
          4'b01_01: pred_next[y][x] = average(b, h);
          4'b01_10: pred_next[y][x] = average(b, j);
          4'b01_11: pred_next[y][x] = average(b, m);
          4'b10_00: pred_next[y][x] = h;
          4'b10_01: pred_next[y][x] = average(h, j);
          4'b10_10: pred_next[y][x] = j;
          4'b10_11: pred_next[y][x] = average(j, m);
          4'b11_00: pred_next[y][x] = average(m_below, h);
          4'b11_01: pred_next[y][x] = average(h, s);
          4'b11_10: pred_next[y][x] = average(j, s);
          default:  pred_next[y][x] = average(m, s);
        endcase
      end
    end
  end

endmodule
