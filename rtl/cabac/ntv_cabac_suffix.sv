// CABAC bypass runs and Exp-Golomb suffixes
module ntv_cabac_suffix
  import ntv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start a sequence: bin count for BYPASS, order k otherwise
    input logic start,
    input suf_mode_e start_mode,
    input logic [4:0] start_count,

    // Decode up to four bins this cycle; commit keeps the result
    input logic advance,
    input logic commit,
    input range_t range,
    input range_t offset,
    input logic [3:0] bits,

    output suf_mode_e mode,
    output logic [2:0] lanes,
    output range_t offset_next,
    output logic finish,
    output logic overflow,
    output logic [15:0] value,
    output logic [16:0] level_abs,
    output logic level_sign,
    output logic [15:0] bypass_bins,
    output logic [4:0] taken
);

  localparam int unsigned SUM_W = 17;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned UEG_K_MAX = 15;
  localparam int unsigned LEVEL_K_MAX = 14;

  logic unary_q;
  logic [COUNT_W-1:0] k_q;
  logic [COUNT_W-1:0] rem_q;
  logic [COUNT_W-1:0] taken_q;
  logic [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] acc_q;
  logic [15:0] bins_q;
  suf_mode_e mode_q;

  logic unary_d;
  logic [COUNT_W-1:0] k_d;
  logic [COUNT_W-1:0] rem_d;
  logic [COUNT_W-1:0] taken_d;
  logic [SUM_W-1:0] sum_d;
  logic [SUM_W-1:0] acc_d;
  logic [15:0] bins_d;

  logic [3:0] lane_bins;
  range_t [3:0] lane_offsets;

  ntv_cabac_bypass #(
      .LANES(4)
  ) u_bypass (
      .range(range),
      .offset(offset),
      .bits(bits),
      .bin_values(lane_bins),
      .offsets(lane_offsets)
  );

  assign mode = mode_q;

  always_comb begin
    logic [2:0] zero_lane;
    logic found_zero;
    logic [COUNT_W:0] k_next;
    logic [SUM_W-1:0] lane_value;
    unary_d = unary_q;
    k_d = k_q;
    rem_d = rem_q;
    taken_d = taken_q;
    sum_d = sum_q;
    acc_d = acc_q;
    bins_d = bins_q;
    zero_lane = '0;
    found_zero = 1'b0;
    k_next = '0;
    lane_value = '0;
    finish = 1'b0;
    overflow = 1'b0;

    if (unary_q) begin
      // Count the leading ones of the unary part
      for (int lane = 3; lane >= 0; lane--) begin
        if (!lane_bins[lane]) begin
          zero_lane  = 3'(lane);
          found_zero = 1'b1;
        end
      end
      lanes = found_zero ? zero_lane + 3'd1 : 3'd4;
      k_next = {1'b0, k_q} + (found_zero ? 6'(zero_lane) : 6'd4);
      sum_d = sum_q + (((SUM_W'(1) << (found_zero ? zero_lane : 3'd4)) - 1'b1) << k_q);
      k_d = k_next[COUNT_W-1:0];
      overflow = (k_next > ((mode_q == SUF_LEVEL) ? 6'(LEVEL_K_MAX) : 6'(UEG_K_MAX)));

      // A level suffix ends with its sign bin
      if (found_zero) begin
        unary_d = 1'b0;
        rem_d   = k_next[COUNT_W-1:0] + 5'(mode_q == SUF_LEVEL);
        finish  = (rem_d == '0);
      end
    end else begin
      // Take up to four tail bins, most significant first
      lanes = (rem_q > 5'd4) ? 3'd4 : rem_q[2:0];
      for (int lane = 0; lane < 4; lane++) begin
        if (3'(lane) < lanes) begin
          lane_value = (lane_value << 1) | SUM_W'(lane_bins[lane]);
          if (mode_q == SUF_BYPASS) begin
            bins_d[4'(taken_q+5'(lane))] = lane_bins[lane];
          end
        end
      end
      acc_d   = (acc_q << lanes) | lane_value;
      rem_d   = rem_q - 5'(lanes);
      taken_d = taken_q + 5'(lanes);
      finish  = (rem_d == '0);
    end
    offset_next = lane_offsets[lanes-3'd1];
  end

  // Results of the finished sequence
  assign value = 16'(sum_d + acc_d);
  assign level_abs = sum_d + (acc_d >> 1) + SUM_W'(LEVEL_PREFIX_MAX + 1);
  assign level_sign = acc_d[0];
  assign bypass_bins = bins_d;
  assign taken = taken_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= SUF_BYPASS;
      unary_q <= 1'b0;
      k_q <= '0;
      rem_q <= '0;
      taken_q <= '0;
      sum_q <= '0;
      acc_q <= '0;
      bins_q <= '0;
    end else if (start) begin
      mode_q <= start_mode;
      unary_q <= (start_mode != SUF_BYPASS);
      k_q <= (start_mode == SUF_BYPASS) ? '0 : start_count;
      rem_q <= (start_mode == SUF_BYPASS) ? start_count : '0;
      taken_q <= '0;
      sum_q <= '0;
      acc_q <= '0;
      bins_q <= '0;
    end else if (advance && commit) begin
      unary_q <= unary_d;
      k_q <= k_d;
      rem_q <= rem_d;
      taken_q <= taken_d;
      sum_q <= sum_d;
      acc_q <= acc_d;
      bins_q <= bins_d;
    end
  end

endmodule
