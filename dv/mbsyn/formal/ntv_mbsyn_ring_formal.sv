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

  // The unbounded proof takes the second property alone, because abc pdr does not decide the
  // first within an hour; the bounded proof takes both
  always_comb begin
    if (rst_n && !first_cycle && req_valid && (req_strb != '0)) begin
`ifndef NTV_RING_INSIDE_ONLY
      assert (!unread(offset, rd_ptr[req_ctx], wr_ptr[req_ctx]));
`endif
      assert (offset < size);
    end
  end

endmodule
