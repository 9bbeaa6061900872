// Formal harness: the ring writer never overwrites unread words
module ntv_mbsyn_ring_formal
  import ntv_pkg::*;
#(
    parameter logic [3:0] RING_WORDS_A = 4'd3,
    parameter logic [3:0] RING_WORDS_B = 4'd4
) (
    input logic clk,

    // Free inputs, new in every cycle
    input logic rst_n,
    input logic in_valid,
    input ctx_t in_ctx,
    input logic req_ready,
    input logic rsp_valid,
    input logic read_step,
    input logic fence_start,
    input ctx_t fence_pick
);

  // Two contexts with rings of a few words; the others stay unused
  logic [NUM_CTX-1:0][31:0] ibuf_bytes;
  ctx_entry_t [NUM_CTX-1:0] ctx_entry;
  logic [NUM_CTX-1:0][31:0] rd_ptr;
  logic [NUM_CTX-1:0][31:0] wr_ptr;
  logic [NUM_CTX-1:0] ctx_idle;
  logic in_ready;
  logic [31:0] in_offset;
  logic req_valid;
  addr_t req_addr;
  ctx_t req_ctx;
  job_t req_job;
  beat_t req_data;
  strb_t req_strb;
  logic req_last;
  logic clear;
  logic fence;
  ctx_t fence_ctx;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ibuf_bytes[ctx] = IBUF_RING_OFFSET + ((ctx == 0) ? {RING_WORDS_A, 5'd0} : {RING_WORDS_B, 5'd0});
      ctx_entry[ctx] = '0;
      ctx_entry[ctx].open = 1'b1;
      ctx_entry[ctx].ibuf_base = addr_t'(ctx) << 28;
      ctx_entry[ctx].ibuf_bytes = ibuf_bytes[ctx];
    end
  end

  // A fence holds until the writer has cleared the context, as every unit acknowledges
  assign clear = fence && ctx_idle[fence_ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence <= 1'b0;
      fence_ctx <= '0;
    end else if (!fence && fence_start) begin
      fence <= 1'b1;
      fence_ctx <= fence_pick;
    end else if (clear) begin
      fence <= 1'b0;
    end
  end

  ntv_mbsyn_ringwr u_ringwr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data('0),
      .in_ctx(in_ctx),
      .in_job('0),
      .in_offset(in_offset),
      .ctx_entry(ctx_entry),
      .rd_ptr(rd_ptr),
      .wr_ptr(wr_ptr),
      .fence(fence),
      .fence_ctx(fence_ctx),
      .clear(clear),
      .ctx_idle(ctx_idle),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr),
      .req_ctx(req_ctx),
      .req_job(req_job),
      .req_data(req_data),
      .req_strb(req_strb),
      .req_last(req_last),
      .rsp_valid(rsp_valid),
      .rsp_err(1'b0)
  );

  // Bursts sent in full, so that a response comes only after the last beat
  logic [5:0] outstanding;
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 6'(req_valid && req_ready && req_last) - 6'(rsp_valid);
    end
  end

  // Back end reader: steps one word at a time through published words
  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!rst_n || (clear && (fence_ctx == ctx_t'(ctx)))) begin
        rd_ptr[ctx] <= '0;
      end else if (read_step && (ctx == 0 || ctx == 1) && (rd_ptr[ctx] != wr_ptr[ctx]) &&
                   !(fence && (fence_ctx == ctx_t'(ctx)))) begin
        rd_ptr[ctx] <= (rd_ptr[ctx] + 32'd32 >= ibuf_bytes[ctx] - IBUF_RING_OFFSET) ? '0 : (rd_ptr[ctx] + 32'd32);
      end
    end
  end

  // Read pointers and context clears of the previous cycle, which the writer's space check sees
  logic [NUM_CTX-1:0][31:0] rd_prev;
  logic [NUM_CTX-1:0] cleared;

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      rd_prev[ctx] <= rd_ptr[ctx];
      cleared[ctx] <= !rst_n || (clear && (fence_ctx == ctx_t'(ctx)));
    end
  end

  // Environment
  always_comb begin
    assume (in_ctx <= 4'd1);
    assume (fence_pick <= 4'd1);
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (rsp_valid) begin
      assume ((outstanding != '0) && rst_n);
    end
  end

  // The proof is not vacuous: a write lands after the reader has wrapped
  always_comb begin
    if (rst_n && !first_cycle) begin
      cover (req_valid && req_ready && req_last && (rd_ptr[0] == '0) && (wr_ptr[0] != '0) && (outstanding > 6'd1));
    end
  end

  // Published words not yet read
  function automatic logic unread(input logic [31:0] word, input logic [31:0] read,
                                  input logic [31:0] write);
    if (read <= write) begin
      return (word >= read) && (word < write);
    end
    return (word >= read) || (word < write);
  endfunction

  // Every burst writes words outside the unread part of its ring and inside the ring
  logic [31:0] offset;
  logic [31:0] size;

  assign size = ibuf_bytes[req_ctx] - IBUF_RING_OFFSET;
  assign offset = 32'(req_addr - ctx_entry[req_ctx].ibuf_base - addr_t'(IBUF_RING_OFFSET)) +
      (req_last ? 32'd32 : 32'd0);

  // Every beat with data lands inside the ring and outside its unread part
  always_comb begin
    if (rst_n && !first_cycle && req_valid && (req_strb != '0)) begin
      assert (!unread(offset, rd_ptr[req_ctx], wr_ptr[req_ctx]));
      assert (offset < size);
    end
  end

  // Induction invariants: the writer's words of each context form one run of ring offsets,
  // from the write pointer through the bursts awaiting responses, the held word and the word
  // FIFO, to the next offset handed out. The run and the unread words never fill the ring.
  localparam int unsigned WORD_FIFO_DEPTH = 4;
  localparam int unsigned WORD_OFFSET_LSB = 0;
  localparam int unsigned WORD_CTX_LSB = 32 + JOB_W;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic [31:0] offset;
  } fifo_word_t;

  // Read the word FIFO in order, the head first
  fifo_word_t fifo_words[WORD_FIFO_DEPTH];
  logic [2:0] word_count;
  logic [1:0] word_head;

  assign word_count = u_ringwr.word_count;
  assign word_head  = u_ringwr.u_word_fifo.rd_ptr;

  always_comb begin
    for (int i = 0; i < WORD_FIFO_DEPTH; i++) begin
      logic [1:0] slot;
      slot = word_head + 2'(i);
      fifo_words[i].valid = 3'(i) < word_count;
      fifo_words[i].ctx = u_ringwr.u_word_fifo.store[slot][WORD_CTX_LSB+:CTX_W];
      fifo_words[i].offset = u_ringwr.u_word_fifo.store[slot][WORD_OFFSET_LSB+:32];
    end
  end

  // Read the bursts awaiting responses, the oldest first. Two rings of three and four words
  // never hold more than six bursts (asserted below), so only the first eight entries are read.
  localparam int unsigned BURST_DEPTH = 8;
  localparam int unsigned BURST_PTR_W = $clog2(MAX_WRITES);

  logic [BURST_PTR_W:0] burst_count;
  logic [BURST_PTR_W-1:0] burst_head;
  logic [BURST_PTR_W-1:0] burst_tail;
  logic [NUM_CTX-1:0][7:0] in_flight;

  assign burst_count = u_ringwr.pending_count;
  assign burst_head  = u_ringwr.u_pending_fifo.rd_ptr;
  assign burst_tail  = u_ringwr.u_pending_fifo.wr_ptr;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      in_flight[ctx] = '0;
      for (int i = 0; i < BURST_DEPTH; i++) begin
        logic [BURST_PTR_W-1:0] slot;
        logic [4:0] burst;
        slot  = burst_head + BURST_PTR_W'(i);
        burst = u_ringwr.u_pending_fifo.store[slot];
        if ((BURST_PTR_W + 1)'(i) < burst_count && burst[4:1] == ctx_t'(ctx)) begin
          in_flight[ctx] = in_flight[ctx] + (burst[0] ? 8'd2 : 8'd1);
        end
      end
    end
  end

  // Step an offset by a number of words around a ring
  function automatic logic [31:0] ahead(input logic [31:0] offset, input logic [7:0] words,
                                        input logic [31:0] size);
    logic [31:0] step;
    step = offset;
    for (int i = 0; i < 8; i++) begin
      if (8'(i) < words) begin
        step = (step + 32'd32 >= size) ? '0 : step + 32'd32;
      end
    end
    return step;
  endfunction

  // Distance from one offset forward to another
  function automatic logic [31:0] distance(input logic [31:0] from, input logic [31:0] to,
                                           input logic [31:0] size);
    return (to >= from) ? (to - from) : (to + size - from);
  endfunction

  logic held_valid;
  logic held_issued;
  logic held_waiting;
  logic pair_latched;
  logic [31:0] held_offset;
  ctx_t held_ctx;

  assign held_valid = u_ringwr.held_valid;
  assign held_issued = u_ringwr.beat;
  assign held_waiting = held_valid && !held_issued;
  assign pair_latched = u_ringwr.pair_latched;
  assign held_offset = u_ringwr.held.offset;
  assign held_ctx = u_ringwr.held.ctx;

  // Unread words, words in flight, and the offsets the next words of each context must have
  logic [NUM_CTX-1:0][31:0] ring_size;
  logic [NUM_CTX-1:0][31:0] used;
  logic [NUM_CTX-1:0][31:0] used_seen;
  logic [NUM_CTX-1:0][31:0] read_lag;
  logic [NUM_CTX-1:0][31:0] unread_seen;
  logic [NUM_CTX-1:0][31:0] issue_at;
  logic [NUM_CTX-1:0][31:0] run_end;
  logic [NUM_CTX-1:0][7:0] words_held;
  logic [NUM_CTX-1:0] run_ok;
  logic [NUM_CTX-1:0] fenced;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ring_size[ctx] = ibuf_bytes[ctx] - IBUF_RING_OFFSET;
      fenced[ctx] = fence && (fence_ctx == ctx_t'(ctx));
      used[ctx] = distance(rd_ptr[ctx], wr_ptr[ctx], ring_size[ctx]) + {in_flight[ctx], 5'd0};
      read_lag[ctx] = distance(rd_prev[ctx], rd_ptr[ctx], ring_size[ctx]);
      unread_seen[ctx] = distance(rd_prev[ctx], wr_ptr[ctx], ring_size[ctx]);
      used_seen[ctx] = unread_seen[ctx] + {in_flight[ctx], 5'd0};
      issue_at[ctx] = ahead(wr_ptr[ctx], in_flight[ctx], ring_size[ctx]);
      run_end[ctx] = issue_at[ctx];
      run_ok[ctx] = 1'b1;
      words_held[ctx] = in_flight[ctx];
      if (held_waiting && (held_ctx == ctx_t'(ctx))) begin
        run_ok[ctx] = run_ok[ctx] && (held_offset == run_end[ctx]);
        run_end[ctx] = ahead(run_end[ctx], 8'd1, ring_size[ctx]);
        words_held[ctx] = words_held[ctx] + 8'd1;
      end
      for (int i = 0; i < WORD_FIFO_DEPTH; i++) begin
        if (fifo_words[i].valid && (fifo_words[i].ctx == ctx_t'(ctx)) &&
            !(i == 0 && held_issued && pair_latched)) begin
          run_ok[ctx] = run_ok[ctx] && (fifo_words[i].offset == run_end[ctx]);
          run_end[ctx] = ahead(run_end[ctx], 8'd1, ring_size[ctx]);
          words_held[ctx] = words_held[ctx] + 8'd1;
        end
      end
      run_ok[ctx] = run_ok[ctx] && (run_end[ctx] == u_ringwr.enq_ptr[ctx]);
    end
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      // Harness and memory
      assert (outstanding == 6'(burst_count) - 6'(held_issued));
      assert (!fence || (fence_ctx <= 4'd1));
      assert (word_count <= 3'(WORD_FIFO_DEPTH));
      assert (burst_count <= 6'd6);
      assert (u_ringwr.u_word_fifo.wr_ptr == word_head + 2'(word_count));
      assert (burst_tail == burst_head + BURST_PTR_W'(burst_count));

      // Writer flags
      assert (!held_issued || held_valid);
      assert (!pair_latched || held_issued);
      assert (!u_ringwr.offered || held_waiting);
      assert (!held_valid || (held_ctx <= 4'd1));
      if (held_issued) begin
        assert (burst_count != '0);
        assert (u_ringwr.u_pending_fifo.store[burst_tail-1'b1] == {held_ctx, pair_latched});
      end
      if (held_issued && pair_latched) begin
        assert (fifo_words[0].valid && (fifo_words[0].ctx == held_ctx));
        assert (!held_offset[5] && (fifo_words[0].offset == held_offset + 32'd32));
      end
      for (int i = 0; i < WORD_FIFO_DEPTH; i++) begin
        assert (!fifo_words[i].valid || (fifo_words[i].ctx <= 4'd1));
      end

      // Every context: offsets inside the ring, the words counted, the ring never full
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx > 1) begin
          assert (rd_ptr[ctx] == '0 && wr_ptr[ctx] == '0 && u_ringwr.enq_ptr[ctx] == '0);
          assert (u_ringwr.pending[ctx] == '0 && in_flight[ctx] == '0);
        end else begin
          assert (rd_ptr[ctx] < ring_size[ctx] && rd_ptr[ctx][4:0] == '0);
          assert (wr_ptr[ctx] < ring_size[ctx] && wr_ptr[ctx][4:0] == '0);
          assert (u_ringwr.enq_ptr[ctx] < ring_size[ctx] && u_ringwr.enq_ptr[ctx][4:0] == '0);
          assert (u_ringwr.pending[ctx] == words_held[ctx]);
          assert (used[ctx] + 32'd32 <= ring_size[ctx]);
          assert (fenced[ctx] || run_ok[ctx]);

          // The read pointer of the previous cycle lags inside the unread words, except in
          // the cycle after a clear, when the context has no word in the writer
          if (cleared[ctx]) begin
            assert (u_ringwr.pending[ctx] == '0);
          end else begin
            assert (rd_prev[ctx] < ring_size[ctx] && rd_prev[ctx][4:0] == '0);
            assert (read_lag[ctx] <= unread_seen[ctx]);
            assert (used_seen[ctx] + 32'd32 <= ring_size[ctx]);
          end
        end
      end
      for (int i = 0; i < WORD_FIFO_DEPTH; i++) begin
        if (fifo_words[i].valid) begin
          assert (fifo_words[i].offset < ring_size[fifo_words[i].ctx]);
          assert (fifo_words[i].offset[4:0] == '0);
        end
      end

      // The held word sits where the next write of its context goes, and a burst already
      // offered has the room it was offered with
      if (held_valid) begin
        assert (held_offset < ring_size[held_ctx] && held_offset[4:0] == '0);
        assert (u_ringwr.held_size == ring_size[held_ctx]);
        assert (u_ringwr.held_read == rd_prev[held_ctx]);
        assert (u_ringwr.held_addr == ((ctx_entry[held_ctx].ibuf_base + addr_t'(IBUF_RING_OFFSET) +
                                        addr_t'(held_offset)) & ~addr_t'(63)));
      end
      if (u_ringwr.offered || held_issued) begin
        assert (held_offset == (held_issued ? ahead(
            wr_ptr[held_ctx],
            in_flight[held_ctx] - (pair_latched ? 8'd2 : 8'd1),
            ring_size[held_ctx]
        ) : issue_at[held_ctx]));
      end
      if (u_ringwr.offered) begin
        assert (used[held_ctx] + 32'd64 <= ring_size[held_ctx]);
        assert (used_seen[held_ctx] + 32'd64 <= ring_size[held_ctx]);
      end
    end
  end

endmodule
