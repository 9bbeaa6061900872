// Job beats and stream DMA
module ntv_host_stream
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs from the dispatcher
    input logic job_valid,
    output logic job_ready,
    input job_desc_t job_desc,
    input addr_t job_addr,

    // Bitstream reads
    ntv_mem_rd_if.client dma_rd,

    // Jobs and bytes to ntv_nal
    ntv_stream_if.source stream,
    output logic busy,
    output ctx_t busy_ctx
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BURST_COUNT_W = AXI_ADDR_W - 5;

  typedef enum logic [1:0] {
    S_IDLE,
    S_SETUP,
    S_DATA,
    S_FINISH
  } state_e;

  state_e state;
  ctx_t job_ctx;
  job_t job_number;
  addr_t start_addr;
  addr_t end_addr;
  addr_t read_addr;
  logic [BURST_COUNT_W-1:0] reads_left;
  logic [BURST_COUNT_W:0] beats_seen;
  logic [BURST_COUNT_W:0] beats_total;
  logic skip_first;
  logic skip_last;
  logic [4:0] offset;
  logic [31:0] remaining;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] stored;
  logic out_free;
  logic accept;
  logic load_data;

  assign out_free = !stream.valid || stream.ready;
  assign job_ready = (state == S_IDLE) && out_free && rst_n;
  assign accept = job_valid && job_ready;

  // Job state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE:
        if (accept && job_desc.kind == JOB_DECODE && job_desc.length != '0) state <= S_SETUP;
        S_SETUP: state <= S_DATA;
        S_DATA: if (load_data && remaining <= 32'(BEAT_BYTES)) state <= S_FINISH;
        default: if (in_flight == '0 && reads_left == '0) state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_ctx <= job_desc.ctx;
      job_number <= job_desc.job;
      start_addr <= job_addr;
      end_addr <= job_addr + addr_t'(job_desc.length) - 1'b1;
    end
  end

  // Burst range of the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_left <= '0;
    end else if (state == S_SETUP) begin
      reads_left <= BURST_COUNT_W'((end_addr >> 6) - (start_addr >> 6) + 1'b1);
    end else if (dma_rd.req_valid && dma_rd.req_ready) begin
      reads_left <= reads_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_SETUP) begin
      read_addr <= {start_addr[AXI_ADDR_W-1:6], 6'b0};
      beats_total <= (BURST_COUNT_W + 1)'(((end_addr >> 6) - (start_addr >> 6) + 1'b1) << 1);
      skip_first <= start_addr[5];
      skip_last <= !end_addr[5];
      offset <= start_addr[4:0];
    end else if (dma_rd.req_valid && dma_rd.req_ready) begin
      read_addr <= read_addr + addr_t'(BURST_BYTES);
    end
  end

  // Read ahead while the prefetch store has room for both beats
  assign dma_rd.req_valid = rst_n && (state == S_DATA || state == S_FINISH) && (reads_left != '0) &&
      ((in_flight + stored) <= COUNT_W'(DEPTH - BURST_BEATS));
  assign dma_rd.req_addr = read_addr;
  assign dma_rd.req_ctx = job_ctx;
  assign dma_rd.req_job = job_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + ((dma_rd.req_valid && dma_rd.req_ready) ? COUNT_W'(BURST_BEATS) : '0)
          - COUNT_W'(dma_rd.rsp_valid);
    end
  end

  // Keep only the beats that hold bytes of the buffer
  logic keep_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || state == S_SETUP) begin
      beats_seen <= '0;
    end else if (dma_rd.rsp_valid) begin
      beats_seen <= beats_seen + 1'b1;
    end
  end

  assign keep_beat = dma_rd.rsp_valid && !(skip_first && beats_seen == '0) &&
      !(skip_last && beats_seen == beats_total - 1'b1);

  logic  store_out_valid;
  logic  store_pop;
  beat_t store_out;
  logic  store_in_ready;

  ntv_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(keep_beat),
      .in_ready(store_in_ready),
      .in_data(dma_rd.rsp_data),
      .out_valid(store_out_valid),
      .out_ready(store_pop),
      .out_data(store_out),
      .count(stored)
  );

  // Realign to the start byte. Each output beat takes the tail of one beat and the head of the next.
  logic have_prev;
  beat_t prev;
  logic alone;
  logic [7:0] low_shift;
  logic [8:0] high_shift;
  beat_t merged;
  logic take_prev;

  assign alone = (remaining <= 32'(BEAT_BYTES) - 32'(offset));
  assign low_shift = {offset, 3'b000};
  assign high_shift = 9'(BEAT_BYTES * 8) - 9'(low_shift);
  assign merged = (offset == '0) ? store_out :
      alone ? (prev >> low_shift) : ((prev >> low_shift) | (store_out << high_shift));

  always_comb begin
    take_prev = 1'b0;
    load_data = 1'b0;
    store_pop = 1'b0;
    if (state == S_DATA && out_free) begin
      if (offset == '0) begin
        load_data = store_out_valid;
        store_pop = store_out_valid;
      end else if (!have_prev) begin
        take_prev = store_out_valid;
        store_pop = store_out_valid;
      end else if (alone) begin
        load_data = 1'b1;
      end else begin
        load_data = store_out_valid;
        store_pop = store_out_valid;
        take_prev = store_out_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == S_SETUP) begin
      have_prev <= 1'b0;
    end else if (take_prev) begin
      have_prev <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_prev) begin
      prev <= store_out;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      remaining <= job_desc.length;
    end else if (load_data) begin
      remaining <= (remaining > 32'(BEAT_BYTES)) ? remaining - 32'(BEAT_BYTES) : '0;
    end
  end

  // Send the job beat, then the data beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream.valid <= 1'b0;
    end else if (accept || load_data) begin
      stream.valid <= 1'b1;
    end else if (stream.ready) begin
      stream.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stream.is_job <= 1'b1;
      stream.job <= job_desc;
      stream.data <= '0;
      stream.bytes <= '0;
      stream.last <= 1'b0;
    end else if (load_data) begin
      stream.is_job <= 1'b0;
      stream.data   <= merged;
      stream.bytes  <= (remaining >= 32'(BEAT_BYTES)) ? 6'(BEAT_BYTES) : 6'(remaining);
      stream.last   <= (remaining <= 32'(BEAT_BYTES));
    end
  end

  assign busy = (state != S_IDLE) || stream.valid;
  assign busy_ctx = job_ctx;

  // Unused
  logic unused;
  assign unused = ^{store_in_ready, dma_rd.rsp_last, dma_rd.rsp_err};

endmodule
