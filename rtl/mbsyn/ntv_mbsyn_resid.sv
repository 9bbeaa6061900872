// CAVLC residual block decoder
module ntv_mbsyn_resid
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block request
    input logic start,
    input resid_req_t req,
    input logic cancel,

    // Bit window
    input logic [WIN_BITS-1:0] window,
    input logic [WIN_COUNT_W-1:0] avail,
    input logic ended,
    output logic [USE_W-1:0] consume,

    // Outcome
    output logic done,
    output logic error,
    output logic [4:0] total_coeff,

    // Coefficients by scan index within the block
    output logic [15:0] coef_we,
    output logic [15:0][5:0] coef_scan,
    output logic signed [15:0][15:0] coef_level
);

  typedef enum logic [2:0] {
    RS_IDLE,
    RS_TOKEN,
    RS_LEVEL,
    RS_ZEROS,
    RS_RUN
  } rs_state_e;

  localparam int unsigned PREFIX_MAX = 17;

  rs_state_e state;
  resid_req_t cur;
  logic [4:0] total;
  logic [1:0] ones;
  logic [4:0] index;
  logic [2:0] suffix_length;
  logic [3:0] zeros_left;
  logic [4:0] position;
  logic signed [15:0] levels[16];
  logic bits_ok;

  // Code table lookups
  logic token_valid;
  logic [4:0] token_length;
  logic [4:0] token_total;
  logic [1:0] token_ones;
  logic [4:0] zeros_table;
  logic zeros_valid;
  logic [3:0] zeros_length;
  logic [3:0] zeros_value;
  logic [2:0] run_table;
  logic run_valid;
  logic [3:0] run_length;
  logic [3:0] run_value;

  assign bits_ok = (avail >= WIN_COUNT_W'(STEP_BITS)) || ended;
  assign total_coeff = (state == RS_TOKEN) ? token_total : total;
  // Trailing-one signs follow coeff_token in the same step
  logic [2:0] sign_bits;
  assign sign_bits   = 3'((window[WIN_BITS-1-:19] << token_length) >> 16);

  assign zeros_table = (cur.max_coef == 5'd4) ? (5'd16 + total) : total;
  assign run_table   = (zeros_left > 4'd6) ? 3'd7 : zeros_left[2:0];

  ntv_mbsyn_vlc_rom u_rom (
      .token_table(cur.token_table),
      .token_bits(window[WIN_BITS-1-:16]),
      .token_valid(token_valid),
      .token_length(token_length),
      .token_total(token_total),
      .token_ones(token_ones),
      .zeros_table(zeros_table),
      .zeros_bits(window[WIN_BITS-1-:9]),
      .zeros_valid(zeros_valid),
      .zeros_length(zeros_length),
      .zeros_value(zeros_value),
      .run_table(run_table),
      .run_bits(window[WIN_BITS-1-:11]),
      .run_valid(run_valid),
      .run_length(run_length),
      .run_value(run_value)
  );

  // Decode level_prefix and level_suffix
  logic [4:0] prefix;
  logic prefix_valid;
  logic [3:0] suffix_size;
  logic [15:0] suffix_field;
  logic [15:0] suffix;
  logic [5:0] level_bits;
  logic [17:0] level_code;
  logic signed [15:0] level_value;
  logic [15:0] level_magnitude;
  logic [2:0] next_suffix_length;
  logic [2:0] raised_suffix_length;

  always_comb begin
    prefix = 5'd31;
    for (int bit_index = PREFIX_MAX; bit_index >= 0; bit_index--) begin
      if (window[WIN_BITS-1-bit_index]) begin
        prefix = 5'(bit_index);
      end
    end
    prefix_valid = (prefix <= 5'(PREFIX_MAX));

    if ((prefix == 5'd14) && (suffix_length == 3'd0)) begin
      suffix_size = 4'd4;
    end else if (prefix >= 5'd15) begin
      suffix_size = 4'(prefix - 5'd3);
    end else begin
      suffix_size = {1'b0, suffix_length};
    end

    suffix_field = 16'((window[WIN_BITS-1-:34] << (prefix + 5'd1)) >> 18);
    suffix = (suffix_size == 4'd0) ? 16'd0 : (suffix_field >> (5'd16 - 5'(suffix_size)));
    level_bits = 6'(prefix) + 6'd1 + 6'(suffix_size);

    level_code = (18'((prefix >= 5'd15) ? 5'd15 : prefix) << suffix_length) + 18'(suffix);
    if ((prefix >= 5'd15) && (suffix_length == 3'd0)) begin
      level_code = level_code + 18'd15;
    end
    if (prefix >= 5'd16) begin
      level_code = level_code + (18'd1 << (prefix - 5'd3)) - 18'd4096;
    end
    if ((index == {3'b000, ones}) && (ones != 2'd3)) begin
      level_code = level_code + 18'd2;
    end

    if (level_code[0]) begin
      level_magnitude = 16'((level_code + 18'd1) >> 1);
      level_value = -$signed(level_magnitude);
    end else begin
      level_magnitude = 16'((level_code + 18'd2) >> 1);
      level_value = $signed(level_magnitude);
    end

    next_suffix_length   = (suffix_length == 3'd0) ? 3'd1 : suffix_length;
    raised_suffix_length = next_suffix_length;
    if ((level_magnitude > (16'd3 << (next_suffix_length - 3'd1))) && (next_suffix_length < 3'd6)) begin
      raised_suffix_length = next_suffix_length + 3'd1;
    end
  end

  // Step through the block
  logic [4:0] last_index;
  logic [3:0] zeros_room;

  assign last_index = total - 5'd1;
  assign zeros_room = 4'(cur.max_coef - total);

  always_comb begin
    consume = '0;
    done = 1'b0;
    error = 1'b0;
    coef_we = '0;

    // Level i sits below the current one by the number of levels between them
    for (int lane = 0; lane < 16; lane++) begin
      logic [3:0] lane_position;
      lane_position = 4'(position - (5'(lane) - index));
      coef_level[lane] = levels[lane];
      coef_scan[lane] = cur.eight ? {lane_position[3:0], cur.interleave} : {2'b00, lane_position[3:0]};
    end
    if (!cancel) begin
      case (state)
        RS_TOKEN: begin
          if (bits_ok) begin
            if (!token_valid || (ended && (WIN_COUNT_W'(token_length) + WIN_COUNT_W'(token_ones) > avail)) ||
                (token_total > cur.max_coef)) begin
              error = 1'b1;
            end else begin
              consume = USE_W'(token_length) + USE_W'(token_ones);
              done = (token_total == 5'd0);
            end
          end
        end
        RS_LEVEL: begin
          if (bits_ok) begin
            if (!prefix_valid || (ended && (WIN_COUNT_W'(level_bits) > avail))) begin
              error = 1'b1;
            end else begin
              consume = level_bits;
            end
          end
        end
        RS_ZEROS: begin
          if ((total != cur.max_coef) && bits_ok) begin
            if (!zeros_valid || (ended && (WIN_COUNT_W'(zeros_length) > avail)) ||
                (zeros_value > zeros_room)) begin
              error = 1'b1;
            end else begin
              consume = USE_W'(zeros_length);
            end
          end
        end
        RS_RUN: begin
          // Once the zeros run out, every remaining level goes out in one step
          if ((index == last_index) || (zeros_left == 4'd0)) begin
            for (int lane = 0; lane < 16; lane++) begin
              coef_we[lane] = (5'(lane) >= index) && (5'(lane) <= last_index);
            end
            done = 1'b1;
          end else if (bits_ok) begin
            if (!run_valid || (ended && (WIN_COUNT_W'(run_length) > avail)) ||
                (run_value > zeros_left)) begin
              error = 1'b1;
            end else begin
              coef_we[index[3:0]] = 1'b1;
              consume = USE_W'(run_length);
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RS_IDLE;
      cur <= '0;
      total <= '0;
      ones <= '0;
      index <= '0;
      suffix_length <= '0;
      zeros_left <= '0;
      position <= '0;
    end else if (cancel || error) begin
      state <= RS_IDLE;
    end else begin
      case (state)
        RS_IDLE: begin
          if (start) begin
            state <= RS_TOKEN;
            cur   <= req;
          end
        end
        RS_TOKEN: begin
          if (bits_ok) begin
            total <= token_total;
            ones <= token_ones;
            index <= {3'b000, token_ones};
            suffix_length <= ((token_total > 5'd10) && (token_ones != 2'd3)) ? 3'd1 : 3'd0;
            if (token_total == 5'd0) begin
              state <= RS_IDLE;
            end else if ({3'b000, token_ones} == token_total) begin
              state <= RS_ZEROS;
            end else begin
              state <= RS_LEVEL;
            end
          end
        end

        RS_LEVEL: begin
          if (bits_ok) begin
            suffix_length <= raised_suffix_length;
            if (index == last_index) begin
              index <= '0;
              state <= RS_ZEROS;
            end else begin
              index <= index + 5'd1;
            end
          end
        end
        RS_ZEROS: begin
          index <= '0;
          if (total == cur.max_coef) begin
            zeros_left <= '0;
            position <= 5'(cur.start_one) + last_index;
            state <= RS_RUN;
          end else if (bits_ok) begin
            zeros_left <= zeros_value;
            position <= 5'(cur.start_one) + last_index + 5'(zeros_value);
            state <= RS_RUN;
          end
        end
        RS_RUN: begin
          if ((index == last_index) || (zeros_left == 4'd0)) begin
            state <= RS_IDLE;
          end else if (bits_ok) begin
            index <= index + 5'd1;
            position <= position - 5'd1 - 5'(run_value);
            zeros_left <= zeros_left - run_value;
          end
        end
        default: state <= RS_IDLE;
      endcase
    end
  end

  // Keep the decoded levels until their positions are known
  always_ff @(posedge clk) begin
    if (state == RS_TOKEN) begin
      levels[0] <= sign_bits[2] ? -16'sd1 : 16'sd1;
      levels[1] <= sign_bits[1] ? -16'sd1 : 16'sd1;
      levels[2] <= sign_bits[0] ? -16'sd1 : 16'sd1;
    end else if (state == RS_LEVEL) begin
      levels[index[3:0]] <= level_value;
    end
  end

endmodule
