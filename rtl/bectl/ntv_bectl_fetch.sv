// Syntax ring prefetch
module ntv_bectl_fetch
  import ntv_pkg::*;
#(
    parameter int unsigned BUF_WORDS = 64,
    localparam int unsigned BUF_PTR_W = $clog2(BUF_WORDS),
    localparam int unsigned BUF_COUNT_W = $clog2(BUF_WORDS + 1),
    localparam int unsigned MAX_BURSTS = BUF_WORDS / 2,
    localparam int unsigned BURST_COUNT_W = $clog2(MAX_BURSTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Control from the record parser
    input logic start,
    input logic run,
    input ctx_t start_ctx,
    input job_t start_job,
    input logic [31:0] start_offset,
    input addr_t start_base,
    input logic [31:0] start_ring_bytes,
    input logic [31:0] wr_ptr,
    output logic idle,
    output logic error,

    // Words in ring order
    output logic head_valid,
    output beat_t head_data,
    output logic [31:0] head_next_offset,
    input logic head_pop,

    ntv_mem_rd_if.client rec_rd
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [31:0] WORD_STEP = 32'(RING_WORD_BYTES);

  // Ring geometry of the current picture
  ctx_t ctx;
  job_t job;
  addr_t ring_base;
  logic [31:0] ring_bytes;
  logic [31:0] fetch_ptr;
  logic [31:0] head_offset;

  // Request and response tracking
  logic req_pending;
  addr_t req_addr;
  logic [1:0] req_keep;
  logic accept;
  logic [BURST_COUNT_W-1:0] bursts;
  logic [BUF_COUNT_W-1:0] reserved_words;
  logic second_beat;
  logic [1:0] rsp_keep;
  logic meta_valid;
  logic meta_in_ready;
  logic issue;

  // Prefetch RAM and its output queue
  logic [BUF_PTR_W-1:0] buf_wr_ptr;
  logic [BUF_PTR_W-1:0] buf_rd_ptr;
  logic [BUF_COUNT_W-1:0] buf_count;
  logic buf_wr;
  logic buf_rd;
  logic buf_rd_q;
  beat_t buf_rd_data;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_rst_n;
  logic out_in_ready;
  logic [BURST_COUNT_W-1:0] meta_count;

  // Offsets one and two words on, wrapped to the ring
  logic [31:0] next_word;
  logic [31:0] after_next_word;
  logic [31:0] fetch_next;
  logic [31:0] head_step;
  logic fetch_odd;
  logic have_word;
  logic have_second;
  logic [1:0] keep_new;
  logic [1:0] keep_words;
  logic credit_ok;

  assign fetch_odd = fetch_ptr[5];
  assign next_word = (fetch_ptr + WORD_STEP >= ring_bytes) ? fetch_ptr + WORD_STEP - ring_bytes
                                                            : fetch_ptr + WORD_STEP;
  assign after_next_word = (next_word + WORD_STEP >= ring_bytes) ?
      next_word + WORD_STEP - ring_bytes : next_word + WORD_STEP;
  assign have_word = (fetch_ptr != wr_ptr);
  assign have_second = !fetch_odd && (next_word != wr_ptr);
  assign keep_new = fetch_odd ? 2'b10 : {have_second, 1'b1};
  assign keep_words = 2'(keep_new[0]) + 2'(keep_new[1]);
  assign fetch_next = (keep_words == 2'd2) ? after_next_word : next_word;
  assign credit_ok = (reserved_words + BUF_COUNT_W'(2) <= BUF_COUNT_W'(BUF_WORDS));
  assign accept = req_pending && rec_rd.req_ready;
  assign issue = (!req_pending || accept) && run && have_word && credit_ok && meta_in_ready
      && (bursts < BURST_COUNT_W'(MAX_BURSTS));

  // Issue one burst at a time from a request register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pending <= 1'b0;
      req_addr <= '0;
      req_keep <= '0;
      fetch_ptr <= '0;
    end else if (start) begin
      fetch_ptr <= start_offset;
    end else begin
      if (accept) begin
        req_pending <= 1'b0;
      end
      if (issue) begin
        req_pending <= 1'b1;
        req_addr <= ring_base + addr_t'({fetch_ptr[31:6], 6'd0});
        req_keep <= keep_new;
        fetch_ptr <= fetch_next;
      end
    end
  end

  // Hold the picture's ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx <= '0;
      job <= '0;
      ring_base <= '0;
      ring_bytes <= '0;
    end else if (start) begin
      ctx <= start_ctx;
      job <= start_job;
      ring_base <= start_base;
      ring_bytes <= start_ring_bytes;
    end
  end

  assign rec_rd.req_valid = rst_n && req_pending;
  assign rec_rd.req_addr  = req_addr;
  assign rec_rd.req_ctx   = ctx;
  assign rec_rd.req_job   = job;

  // Keep bits of the bursts in flight, in request order
  ntv_fifo #(
      .WIDTH(2),
      .DEPTH(MAX_BURSTS)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(meta_in_ready),
      .in_data(req_keep),
      .out_valid(meta_valid),
      .out_ready(rec_rd.rsp_valid && rec_rd.rsp_last),
      .out_data(rsp_keep),
      .count(meta_count)
  );

  assign bursts = meta_count + BURST_COUNT_W'(req_pending);

  // Track the beat within each burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_beat <= 1'b0;
    end else if (rec_rd.rsp_valid) begin
      second_beat <= !rec_rd.rsp_last;
    end
  end

  // Store kept beats; a word at or past the write pointer is dropped
  assign buf_wr = rec_rd.rsp_valid && !rec_rd.rsp_err && meta_valid
      && (second_beat ? rsp_keep[1] : rsp_keep[0]);

  // Report an error response; the context reset that follows ends the picture
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      error <= 1'b0;
    end else if (rec_rd.rsp_valid && rec_rd.rsp_err) begin
      error <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      buf_wr_ptr <= '0;
      buf_rd_ptr <= '0;
      buf_count  <= '0;
      buf_rd_q   <= 1'b0;
    end else begin
      if (buf_wr) begin
        buf_wr_ptr <= buf_wr_ptr + 1'b1;
      end
      if (buf_rd) begin
        buf_rd_ptr <= buf_rd_ptr + 1'b1;
      end
      buf_count <= buf_count + BUF_COUNT_W'(buf_wr) - BUF_COUNT_W'(buf_rd);
      buf_rd_q  <= buf_rd;
    end
  end

  ntv_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_WORDS)
  ) u_buf (
      .clk(clk),
      .wr_en(buf_wr),
      .wr_addr(buf_wr_ptr),
      .wr_data(rec_rd.rsp_data),
      .rd_en(buf_rd),
      .rd_addr(buf_rd_ptr),
      .rd_data(buf_rd_data)
  );

  // Move words from the RAM into a small flop queue so the head has no RAM delay
  assign buf_rd = (buf_count != '0) && out_in_ready && (out_count + OUT_COUNT_W'(buf_rd_q) < OUT_COUNT_W'(OUT_DEPTH - 1));
  assign out_rst_n = rst_n && !start;

  ntv_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(out_rst_n),
      .in_valid(buf_rd_q),
      .in_ready(out_in_ready),
      .in_data(buf_rd_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_data),
      .count(out_count)
  );

  // Reserve room for every kept word still in flight
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reserved_words <= '0;
    end else begin
      reserved_words <= reserved_words
          + (issue ? BUF_COUNT_W'(keep_words) : '0)
          - BUF_COUNT_W'(head_valid && head_pop);
    end
  end

  // Ring offset after the head word
  assign head_step = (head_offset + WORD_STEP >= ring_bytes) ? head_offset + WORD_STEP - ring_bytes
                                                              : head_offset + WORD_STEP;
  assign head_next_offset = head_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_offset <= '0;
    end else if (start) begin
      head_offset <= start_offset;
    end else if (head_valid && head_pop) begin
      head_offset <= head_step;
    end
  end

  assign idle = !req_pending && (meta_count == '0);

endmodule
