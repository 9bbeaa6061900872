// Syntax ring writer
module ntv_mbsyn_ringwr
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record words in ring order
    input logic in_valid,
    output logic in_ready,
    input beat_t in_data,
    input ctx_t in_ctx,
    input job_t in_job,
    output logic [31:0] in_offset,

    // Context buffers and the reader's pointers
    input ctx_entry_t [NUM_CTX-1:0] ctx_entry,
    input logic [NUM_CTX-1:0][31:0] rd_ptr,
    output logic [NUM_CTX-1:0][31:0] wr_ptr,

    // Context reset: drop the context's words, then clear its pointers
    input logic fence,
    input ctx_t fence_ctx,
    input logic clear,
    output logic [NUM_CTX-1:0] ctx_idle,

    // Memory writes
    output logic  req_valid,
    input  logic  req_ready,
    output addr_t req_addr,
    output ctx_t  req_ctx,
    output job_t  req_job,
    output beat_t req_data,
    output strb_t req_strb,
    output logic  req_last,
    input  logic  rsp_valid,
    input  logic  rsp_err
);

  typedef struct packed {
    beat_t data;
    ctx_t ctx;
    job_t job;
    logic [31:0] offset;
  } word_t;

  typedef struct packed {
    ctx_t ctx;
    logic pair;
  } pending_t;

  localparam int unsigned WORD_DEPTH = 4;
  localparam int unsigned PENDING_W = 8;

  // Ring size per context, whole words only
  function automatic logic [31:0] ring_bytes(input logic [31:0] ibuf_bytes);
    logic [31:0] size;
    size = ibuf_bytes - IBUF_RING_OFFSET;
    return size & ~32'(RING_WORD_BYTES - 1);
  endfunction

  // Burst address of a ring word
  function automatic addr_t ring_address(input addr_t ibuf_base, input logic [31:0] offset);
    addr_t address;
    address = ibuf_base + addr_t'(IBUF_RING_OFFSET) + addr_t'(offset);
    address[5:0] = '0;
    return address;
  endfunction

  function automatic logic [31:0] next_offset(input logic [31:0] offset, input logic [31:0] size);
    logic [31:0] step;
    step = offset + RING_WORD_BYTES;
    return (step >= size) ? '0 : step;
  endfunction

  // Give every word its ring offset as it enters
  logic [NUM_CTX-1:0][31:0] enq_ptr;
  logic [NUM_CTX-1:0][PENDING_W-1:0] pending;
  word_t in_word;
  logic fifo_in_ready;
  logic enq;

  assign in_offset = enq_ptr[in_ctx];
  assign in_word = '{data: in_data, ctx: in_ctx, job: in_job, offset: enq_ptr[in_ctx]};
  assign in_ready = fifo_in_ready && rst_n;
  assign enq = in_valid && in_ready;

  word_t head;
  logic head_valid;
  logic head_pop;
  logic [$clog2(WORD_DEPTH+1)-1:0] word_count;

  ntv_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(WORD_DEPTH)
  ) u_word_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(enq),
      .in_ready(fifo_in_ready),
      .in_data(in_word),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(word_count)
  );

  // Hold one word and pair it with the next when they share a burst
  word_t held;
  logic held_valid;
  addr_t held_addr;
  logic [31:0] held_size;
  logic [31:0] held_read;
  logic [31:0] held_free;
  logic held_load;
  ctx_t read_ctx;
  logic pair;
  logic space_ok;
  logic beat;
  logic pending_ready;
  logic issue_first;
  logic issue_done;
  logic drop;

  assign held_free = (held_read > held.offset) ? (held_read - held.offset) :
      (held_size - held.offset + held_read);
  assign pair = !held.offset[5] && head_valid && (head.ctx == held.ctx) &&
      (head.offset == held.offset + RING_WORD_BYTES) && (held_free > 32'(2 * RING_WORD_BYTES));
  assign space_ok = held_free > 32'(RING_WORD_BYTES);

  // Send two beats per burst; a lone word sits in its own half
  logic pair_latched;

  // A fenced context's words are dropped, because its reader has stopped. A request already
  // offered is kept until it is taken, because a valid may not be withdrawn.
  logic offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
    end else begin
      offered <= req_valid && !req_ready && !beat;
    end
  end

  assign drop = held_valid && !beat && !offered && fence && (held.ctx == fence_ctx);

  always_comb begin
    req_valid = held_valid && (beat || offered || (space_ok && pending_ready && !drop));
    req_addr  = held_addr;
    req_ctx   = held.ctx;
    req_job   = held.job;
    req_last  = beat;
    req_data  = held.data;
    req_strb  = '1;
    if (!beat) begin
      if (held.offset[5]) begin
        req_strb = '0;
      end
    end else begin
      if (pair_latched) begin
        req_data = head.data;
      end else if (!held.offset[5]) begin
        req_strb = '0;
      end
    end
  end

  assign issue_first = req_valid && req_ready && !beat;
  assign issue_done = req_valid && req_ready && beat;
  assign head_pop = (!held_valid && head_valid) || (issue_done && pair_latched) ||
      ((issue_done || drop) && head_valid);

  // Bursts waiting for their responses, in order
  pending_t pending_in;
  pending_t pending_head;
  logic pending_valid;
  logic [$clog2(MAX_WRITES+1)-1:0] pending_count;

  assign pending_in = '{ctx: held.ctx, pair: pair};

  ntv_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(MAX_WRITES)
  ) u_pending_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_first),
      .in_ready(pending_ready),
      .in_data(pending_in),
      .out_valid(pending_valid),
      .out_ready(rsp_valid),
      .out_data(pending_head),
      .count(pending_count)
  );

  // Load the next word with its burst address and ring size. A context table entry does not
  // change while its context has a job, so the table need not reach the write port.
  assign held_load = (!held_valid || issue_done || drop) && !(issue_done && pair_latched);

  // Follow the read pointer of the held context one cycle late. A late pointer shows less
  // space, never more, because it only moves forward while the context has words here.
  assign read_ctx  = held_load ? head.ctx : held.ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      held_valid <= 1'b0;
      held_addr <= '0;
      held_size <= '0;
      held_read <= '0;
      beat <= 1'b0;
      pair_latched <= 1'b0;
    end else begin
      if (issue_first) begin
        beat <= 1'b1;
        pair_latched <= pair;
      end
      if (issue_done) begin
        beat <= 1'b0;
        pair_latched <= 1'b0;
      end
      if (held_load) begin
        held_valid <= head_valid;
        held <= head;
        held_addr <= ring_address(ctx_entry[head.ctx].ibuf_base, head.offset);
        held_size <= ring_bytes(ctx_entry[head.ctx].ibuf_bytes);
      end else if (issue_done && pair_latched) begin
        held_valid <= 1'b0;
      end
      held_read <= rd_ptr[read_ctx];
    end
  end

  // Move the write pointer on each response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_ptr <= '0;
      wr_ptr  <= '0;
      pending <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic [PENDING_W-1:0] added;
        logic [PENDING_W-1:0] retired;
        added   = (enq && (in_ctx == ctx_t'(ctx))) ? PENDING_W'(1) : '0;
        retired = (drop && (held.ctx == ctx_t'(ctx))) ? PENDING_W'(1) : '0;
        if (rsp_valid && pending_valid && (pending_head.ctx == ctx_t'(ctx))) begin
          retired = retired + (pending_head.pair ? PENDING_W'(2) : PENDING_W'(1));
          wr_ptr[ctx] <= pending_head.pair ? next_offset(
              next_offset(
                  wr_ptr[ctx], ring_bytes(ctx_entry[ctx].ibuf_bytes)
              ),
              ring_bytes(
                  ctx_entry[ctx].ibuf_bytes)
          ) : next_offset(
              wr_ptr[ctx], ring_bytes(ctx_entry[ctx].ibuf_bytes)
          );
        end
        if (added != '0) begin
          enq_ptr[ctx] <= next_offset(enq_ptr[ctx], ring_bytes(ctx_entry[ctx].ibuf_bytes));
        end
        pending[ctx] <= pending[ctx] + added - retired;
        if (clear && (fence_ctx == ctx_t'(ctx))) begin
          enq_ptr[ctx] <= '0;
          wr_ptr[ctx]  <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_idle[ctx] = (pending[ctx] == '0) && !(enq && (in_ctx == ctx_t'(ctx)));
    end
  end

  // A failed write still moves the pointer; the context is reset by the error path
  logic unused;
  assign unused = rsp_err ^ (^word_count) ^ (^pending_count);

endmodule
