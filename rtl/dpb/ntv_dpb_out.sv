// Picture output queue
module ntv_dpb_out
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Pictures in output order
    input logic push,
    input out_entry_t push_entry,
    output logic push_ready,
    input logic [NUM_CTX-1:0][MAX_SLOTS-1:0] recon,
    input logic [NUM_CTX-1:0][MAX_SLOTS-1:0] desc_wait,
    output logic pic_valid,
    output cpl_entry_t pic,
    input logic pic_ready,
    input logic pic_done,
    output logic popped,
    output out_entry_t popped_entry,

    // Contexts whose PIC entries are dropped, and contexts with entries queued
    input  logic [NUM_CTX-1:0] drop_ctx,
    output logic [NUM_CTX-1:0] queued
);

  // Output queue
  logic queue_valid;
  logic queue_ready;
  out_entry_t queue_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] count;
  logic sent;

  ntv_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(push_ready),
      .in_data(push_entry),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data(queue_head),
      .count(count)
  );

  // Hold the head in a register, so that the slot flag lookup does not start behind the queue's
  // read multiplexer
  logic head_valid;
  out_entry_t head;
  assign queue_ready = !head_valid || popped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (queue_ready) begin
      head_valid <= queue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_ready) begin
      head <= queue_head;
    end
  end

  // Drop the head of a fenced or timed-out context without a PIC entry. An entry already
  // offered to the host stays offered, because a valid is never withdrawn.
  logic offered;
  logic drop;
  assign drop = head_valid && !sent && !offered && drop_ctx[head.ctx];

  // PIC entry once the picture and its descriptor are written
  assign pic_valid = head_valid && !sent && (offered || (!drop_ctx[head.ctx] &&
      recon[head.ctx][head.slot] && !desc_wait[head.ctx][head.slot]));
  always_comb begin
    pic = '0;
    pic.kind = CPL_PIC;
    pic.ctx = 8'(head.ctx);
    pic.code = head.structure;
    pic.slot = 8'(head.slot);
    pic.tag = head.tag;
    pic.word2 = head.poc;
    pic.word3 = 32'(head.errmb);
  end

  // A picture counts as output once its entry is written
  assign popped = (sent && pic_done) || drop;
  assign popped_entry = head;

  // Count the entries of each context
  logic [NUM_CTX-1:0][$clog2(OUT_DEPTH+1)-1:0] ctx_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_count <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((push && push_ready && (push_entry.ctx == ctx_t'(c))) && !(popped && (head.ctx == ctx_t'(c)))) begin
          ctx_count[c] <= ctx_count[c] + 1'b1;
        end else if (!(push && push_ready && (push_entry.ctx == ctx_t'(c))) && popped &&
                     (head.ctx == ctx_t'(c))) begin
          ctx_count[c] <= ctx_count[c] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      queued[c] = (ctx_count[c] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
    end else begin
      offered <= pic_valid && !pic_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= 1'b0;
    end else if (pic_valid && pic_ready) begin
      sent <= 1'b1;
    end else if (popped) begin
      sent <= 1'b0;
    end
  end

  // Queue level
  logic unused;
  assign unused = ^count;

endmodule
