// CABAC bit buffer
module ntv_cabac_bitbuf
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned WINDOW_NEED = 16,
    parameter int unsigned BUF_BITS = 64,
    parameter int unsigned BUF_COUNT_W = 7,
    parameter int unsigned WORD_BITS = 32,
    parameter int unsigned USED_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,
    input logic init_accept,

    // Word channel from the bit reader
    input logic bits_valid,
    output logic bits_ready,
    input logic [WORD_BITS-1:0] bits_data,
    input logic [5:0] bits_count,
    input logic bits_end,
    output logic [USED_W-1:0] bits_used,
    output logic bits_release,

    // Step side
    input logic stop_taken,
    input logic stop_engine,
    input logic [4:0] used,
    output logic [WINDOW_NEED-1:0] bits,
    output logic bits_ok,
    output logic [31:0] fits_count,
    output logic [31:0] fits_avail,

    // Buffer state, for the checker
    output logic [BUF_BITS-1:0] buffer_q,
    output logic [BUF_COUNT_W-1:0] buffer_count_q,
    output logic buffer_end_q,
    output logic lent_q,
    output logic take
);

  // Bits past buffer_count_q are zero, apart from the stop bit after the last word
  logic bits_ready_q;
  logic [USED_W-1:0] bits_used_q;
  logic bits_release_q;
  logic [BUF_COUNT_W-1:0] bits_avail;

  assign bits = buffer_q[BUF_BITS-1-:WINDOW_NEED];
  assign bits_avail = buffer_count_q + BUF_COUNT_W'(buffer_end_q && !stop_taken);
  assign bits_ok = buffer_end_q || (buffer_count_q >= BUF_COUNT_W'(WINDOW_NEED));

  // Decode the bit counts that fit the buffer ahead of the step, so that the late step result
  // only selects
  always_comb begin
    for (int amount = 0; amount < 32; amount++) begin
      fits_count[amount] = (BUF_COUNT_W'(amount) <= buffer_count_q);
      fits_avail[amount] = (BUF_COUNT_W'(amount) <= bits_avail);
    end
  end

  // Bits taken from the slice data; the stop bit is not counted
  logic [USED_W-1:0] consumed;
  logic [WORD_BITS:0] word_ext;
  logic [BUF_BITS+WORD_BITS-1:0] joined;
  logic [BUF_BITS+WORD_BITS-1:0] moved;
  logic [BUF_BITS-1:0] shifted;
  logic unused_moved;
  logic [BUF_COUNT_W-1:0] buffer_count_d;
  logic [BUF_COUNT_W-1:0] count_after_take;

  assign consumed = fits_count[used] ? used : USED_W'(buffer_count_q);
  assign take = bits_valid && bits_ready_q && !cancel && !init_accept;

  // Place the new word and its stop bit behind the buffered bits ahead of the step, then shift
  // by the step's bit count, which arrives last
  assign word_ext = {bits_data, 1'b0} |
      (bits_end ? ((WORD_BITS + 1)'(1) << (6'(WORD_BITS) - bits_count)) : '0);
  assign joined = {buffer_q, WORD_BITS'(0)} |
      (take ? ({word_ext, (BUF_BITS - 1)'(0)} >> buffer_count_q) : '0);
  assign moved = joined << used;
  assign shifted = moved[BUF_BITS+WORD_BITS-1-:BUF_BITS];
  assign unused_moved = ^moved[WORD_BITS-1:0];
  assign count_after_take = buffer_count_q + (take ? BUF_COUNT_W'(bits_count) : '0);
  assign buffer_count_d = count_after_take - BUF_COUNT_W'(consumed);

  // Register the buffer and the word channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_q <= '0;
      buffer_count_q <= '0;
      buffer_end_q <= 1'b0;
      lent_q <= 1'b0;
      bits_ready_q <= 1'b0;
      bits_used_q <= '0;
      bits_release_q <= 1'b0;
    end else if (cancel || init_accept) begin
      // The ready rises a cycle after the init, behind the release of the previous slice's bits
      buffer_q <= '0;
      buffer_count_q <= '0;
      buffer_end_q <= 1'b0;
      lent_q <= init_accept;
      bits_ready_q <= 1'b0;
      bits_used_q <= '0;
      bits_release_q <= lent_q;
    end else if (stop_engine) begin
      buffer_q <= '0;
      buffer_count_q <= '0;
      buffer_end_q <= 1'b0;
      lent_q <= 1'b0;
      bits_ready_q <= 1'b0;
      bits_used_q <= consumed;
      bits_release_q <= lent_q;
    end else begin
      buffer_q <= shifted;
      buffer_count_q <= buffer_count_d;
      if (take && bits_end) begin
        buffer_end_q <= 1'b1;
      end
      bits_ready_q <= lent_q && (count_after_take < BUF_COUNT_W'(WORD_BITS));
      bits_used_q <= consumed;
      bits_release_q <= 1'b0;
    end
  end

  assign bits_ready = rst_n && bits_ready_q;
  assign bits_used = bits_used_q;
  assign bits_release = bits_release_q;

endmodule
