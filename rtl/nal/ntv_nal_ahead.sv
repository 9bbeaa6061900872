// Slice header lookahead
module ntv_nal_ahead
  import ntv_pkg::*;
  import ntv_nal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DECODE buffer to scan
    input logic start,
    input addr_t start_addr,
    input logic [31:0] start_length,
    input ctx_t start_ctx,
    input job_t start_job,
    input logic flush,

    // Work of a fenced context: its scan, its reads in flight or its job waiting to start
    input  ctx_t fence_ctx,
    output logic fence_busy,

    // Bitstream reads
    output logic  rd_req_valid,
    input  logic  rd_req_ready,
    output addr_t rd_req_addr,
    output ctx_t  rd_req_ctx,
    output job_t  rd_req_job,
    input  logic  rd_rsp_valid,
    input  beat_t rd_rsp_data,

    // Slice NAL headers in stream order, then the end of the buffer
    output logic  head_valid,
    input  logic  head_ready,
    output head_t head
);

  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned POS_W = 6;
  localparam int unsigned BUF_BEATS = 16;
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned BURST_COUNT_W = 27;

  typedef enum logic [1:0] {
    A_IDLE,
    A_RUN,
    A_DONE,
    A_FLUSH
  } state_e;

  state_e state;

  // Job
  logic pending;
  addr_t pending_addr;
  logic [31:0] pending_length;
  ctx_t pending_ctx;
  job_t pending_job;
  addr_t job_start;
  addr_t job_end;
  ctx_t job_ctx;
  job_t job_number;
  addr_t read_addr;
  logic [BURST_COUNT_W-1:0] reads_left;
  logic [BUF_COUNT_W:0] in_flight;

  // Beat buffer
  logic buf_in_ready;
  logic buf_valid;
  logic buf_pop;
  beat_t buf_data;
  logic [BUF_COUNT_W-1:0] buf_count;
  addr_t buf_addr;

  ntv_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_BEATS)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_rsp_valid),
      .in_ready(buf_in_ready),
      .in_data(rd_rsp_data),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data(buf_data),
      .count(buf_count)
  );

  // Header queue
  logic head_push;
  logic head_in_ready;
  head_t head_in;
  logic head_pop;
  logic [$clog2(HEAD_DEPTH+1)-1:0] head_count;
  logic unused;
  assign unused = ^{head_count, buf_in_ready};

  ntv_fifo #(
      .WIDTH($bits(head_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_heads (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(head_push),
      .in_ready(head_in_ready),
      .in_data(head_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(head_count)
  );

  assign head_pop = head_valid && (head_ready || (state == A_FLUSH));

  // Reads reserve buffer space for both beats
  assign rd_req_valid = ((state == A_RUN) || (state == A_FLUSH)) && (reads_left != '0) &&
      ((32'(in_flight) + 32'(buf_count) + 32'd2) <= 32'(BUF_BEATS));
  assign rd_req_addr = read_addr;
  assign rd_req_ctx = job_ctx;
  assign rd_req_job = job_number;

  // Valid bytes of a beat
  function automatic logic [POS_W-1:0] beat_low(input addr_t beat_addr, input addr_t first);
    if (beat_addr >= first) begin
      return '0;
    end else if (first - beat_addr >= addr_t'(BEAT_BYTES)) begin
      return POS_W'(BEAT_BYTES);
    end else begin
      return POS_W'(first - beat_addr);
    end
  endfunction

  function automatic logic [POS_W-1:0] beat_high(input addr_t beat_addr, input addr_t last);
    if (beat_addr >= last) begin
      return '0;
    end else if (last - beat_addr >= addr_t'(BEAT_BYTES)) begin
      return POS_W'(BEAT_BYTES);
    end else begin
      return POS_W'(last - beat_addr);
    end
  endfunction

  // Current beat and the one behind it
  logic cur_valid;
  logic [BEAT_BYTES-1:0][7:0] cur_data;
  logic [POS_W-1:0] cur_low;
  logic [POS_W-1:0] cur_high;
  logic cur_last;
  logic [POS_W-1:0] pos;
  logic [1:0] zeros;
  logic [BEAT_BYTES-1:0][7:0] next_data;
  logic [POS_W-1:0] next_high;

  assign next_data = buf_data;
  assign next_high = beat_high(buf_addr, job_end);

  // Start codes from the search position
  logic [BEAT_BYTES-1:0] zero_at;
  logic [BEAT_BYTES-1:0] start_at;
  logic found;
  logic [POS_W-1:0] found_pos;
  logic [1:0] end_zeros;

  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      zero_at[k] = (POS_W'(k) >= cur_low) && (POS_W'(k) < cur_high) && (cur_data[k] == 8'h00);
    end
    for (int k = 0; k < BEAT_BYTES; k++) begin
      logic prev1;
      logic prev2;
      if (k >= 2) begin
        prev1 = zero_at[k-1];
        prev2 = zero_at[k-2];
      end else if (k == 1) begin
        prev1 = zero_at[0];
        prev2 = (zeros != 2'd0);
      end else begin
        prev1 = (zeros != 2'd0);
        prev2 = (zeros == 2'd2);
      end
      start_at[k] = (POS_W'(k) >= pos) && (POS_W'(k) < cur_high) && (cur_data[k] == 8'h01) &&
          prev1 && prev2;
    end

    found = 1'b0;
    found_pos = '0;
    for (int k = BEAT_BYTES - 1; k >= 0; k--) begin
      if (start_at[k]) begin
        found = 1'b1;
        found_pos = POS_W'(k);
      end
    end

    // Zero run at the end of the beat
    end_zeros = zeros;
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if ((POS_W'(k) >= cur_low) && (POS_W'(k) < cur_high)) begin
        if (zero_at[k]) begin
          end_zeros = (end_zeros == 2'd2) ? 2'd2 : end_zeros + 2'd1;
        end else begin
          end_zeros = 2'd0;
        end
      end
    end
  end

  // Header bytes after a start code, from this beat and the next
  logic [2*BEAT_BYTES-1:0][7:0] pair;
  logic [POS_W:0] pair_end;
  logic [POS_W:0] capture_from;
  logic capture_ready;
  logic [HEAD_COUNT_W-1:0] capture_count;
  logic [HEAD_BYTES-1:0][7:0] capture;
  logic is_slice;

  assign pair = {next_data, cur_data};
  assign capture_from = 7'(found_pos) + 7'd1;
  assign pair_end = cur_last ? 7'(cur_high) : 7'(BEAT_BYTES) + 7'(next_high);
  assign capture_ready = cur_last || buf_valid ||
      ((7'(found_pos) + 7'(HEAD_BYTES)) < 7'(BEAT_BYTES));

  always_comb begin
    for (int i = 0; i < HEAD_BYTES; i++) begin
      capture[i] = pair[capture_from+7'(i)];
    end
    if (pair_end <= capture_from) begin
      capture_count = '0;
    end else if (pair_end - capture_from >= 7'(HEAD_BYTES)) begin
      capture_count = HEAD_COUNT_W'(HEAD_BYTES);
    end else begin
      capture_count = HEAD_COUNT_W'(pair_end - capture_from);
    end
    is_slice = (capture_count != '0) && !capture[0][7] &&
        ((capture[0][4:0] == NAL_SLICE) || (capture[0][4:0] == NAL_IDR));
  end

  // Scan step
  logic step_start;
  logic step_advance;
  logic step_finish;
  logic step_load;

  assign step_start = (state == A_RUN) && cur_valid && found && capture_ready &&
      (!is_slice || head_in_ready);
  assign step_advance = (state == A_RUN) && cur_valid && !found && !cur_last && buf_valid;
  assign step_finish = (state == A_RUN) && cur_valid && !found && cur_last && head_in_ready;
  assign step_load = (state == A_RUN) && !cur_valid && buf_valid;
  // Beats past the end of the buffer are dropped
  assign buf_pop = step_advance || step_load || ((state == A_DONE || state == A_FLUSH) && buf_valid);

  always_comb begin
    head_in   = '0;
    head_push = 1'b0;
    if (step_start && is_slice) begin
      head_in.count = capture_count;
      head_in.bytes = capture;
      head_push = 1'b1;
    end else if (step_finish) begin
      head_in.job_end = 1'b1;
      head_push = 1'b1;
    end
  end

  assign fence_busy = ((state != A_IDLE) && (job_ctx == fence_ctx)) || (pending && (pending_ctx == fence_ctx));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= A_IDLE;
      pending <= 1'b0;
      in_flight <= '0;
      reads_left <= '0;
      cur_valid <= 1'b0;
      cur_last <= 1'b0;
      pos <= '0;
      zeros <= '0;
      job_ctx <= '0;
      job_number <= '0;
      buf_addr <= '0;
    end else begin
      // Reads in flight
      in_flight <= in_flight + ((rd_req_valid && rd_req_ready) ? (BUF_COUNT_W + 1)'(2) : '0) -
          (BUF_COUNT_W + 1)'(rd_rsp_valid);
      if (rd_req_valid && rd_req_ready) begin
        read_addr  <= read_addr + addr_t'(BURST_BYTES);
        reads_left <= reads_left - 1'b1;
      end

      // Job to start once the previous one is drained. A flush without a new job drops the waiting
      // one, because its job has ended or its context is being reset.
      if (flush && !start) begin
        pending <= 1'b0;
      end
      if (start) begin
        pending <= 1'b1;
        pending_addr <= start_addr;
        pending_length <= start_length;
        pending_ctx <= start_ctx;
        pending_job <= start_job;
      end

      case (state)
        A_IDLE: begin
          if (pending && !start && !flush) begin
            pending <= 1'b0;
            job_start <= pending_addr;
            job_end <= pending_addr + addr_t'(pending_length);
            job_ctx <= pending_ctx;
            job_number <= pending_job;
            read_addr <= {pending_addr[AXI_ADDR_W-1:6], 6'd0};
            buf_addr <= {pending_addr[AXI_ADDR_W-1:6], 6'd0};
            reads_left <= BURST_COUNT_W'((33'(pending_addr[5:0]) + 33'(pending_length) + 33'd63) >> 6);
            cur_valid <= 1'b0;
            zeros <= '0;
            state <= A_RUN;
          end
        end
        A_RUN: begin
          if (step_start) begin
            pos <= found_pos + POS_W'(1);
          end
          if (step_load || step_advance) begin
            cur_valid <= 1'b1;
            cur_data <= buf_data;
            cur_low <= beat_low(buf_addr, job_start);
            cur_high <= next_high;
            cur_last <= (buf_addr + addr_t'(BEAT_BYTES)) >= job_end;
            pos <= beat_low(buf_addr, job_start);
            buf_addr <= buf_addr + addr_t'(BEAT_BYTES);
          end
          if (step_advance) begin
            zeros <= end_zeros;
          end
          if (step_finish) begin
            cur_valid <= 1'b0;
            state <= A_DONE;
          end
        end
        A_DONE: begin
        end
        default: begin
          cur_valid <= 1'b0;
          if ((reads_left == '0) && (in_flight == '0) && !buf_valid && !head_valid) begin
            state <= A_IDLE;
          end
        end
      endcase

      // A flush drops the scan and every read behind it; a request already raised is still made.
      // A fence holds flush high for many cycles, so a drain already under way is left to finish.
      if (flush) begin
        cur_valid  <= 1'b0;
        reads_left <= BURST_COUNT_W'(rd_req_valid && !rd_req_ready);
        if ((state == A_RUN) || (state == A_DONE)) begin
          state <= A_FLUSH;
        end
      end
    end
  end

endmodule
