// NAL parser assertions
module ntv_nal_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stream_ready,
    input logic evt_valid,
    input logic evt_ready,
    input fe_evt_e evt_kind,
    input logic evt_bad,
    input logic word_valid,
    input logic word_ready,
    input logic [5:0] word_index,
    input logic bits_valid,
    input logic bits_ready,
    input logic [31:0] bits_data,
    input logic [5:0] bits_count,
    input logic bits_last,
    input logic rd_valid,
    input logic rd_ready,
    input addr_t rd_addr,
    input logic wr_valid,
    input logic wr_ready,
    input addr_t wr_addr,
    input logic wr_last,
    input ctx_t evt_ctx,
    input logic slice_busy,
    input ctx_t slice_ctx,
    input ctx_t rd_ctx,
    input ctx_t wr_ctx,
    input logic fence_req,
    input ctx_t fence_ctx,
    input logic fence_done,
    input logic job_in,
    input logic job_in_full,
    input logic job_out,
    input logic job_out_empty
);

  // Nothing is accepted in reset
  a_stream_reset :
  assert property (@(posedge clk) !rst_n |-> !stream_ready);

  // Events, record words and slice data hold until taken
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid && !evt_ready |=> evt_valid && $stable(
      evt_kind
  ) && $stable(
      evt_bad
  ));

  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid && !word_ready |=> word_valid && $stable(
      word_index
  ));

  a_bits_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bits_valid && !bits_ready |=> bits_valid && $stable(
      bits_data
  ) && $stable(
      bits_count
  ) && $stable(
      bits_last
  ));

  // Slice data words carry 1 to 32 bits
  a_bits_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    bits_valid |-> (bits_count >= 6'd1) && (bits_count <= 6'd32));

  // Record words are scaling words 1-7 or weight words 40-55
  a_word_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    word_valid |-> ((word_index >= 6'd1) && (word_index <= 6'd7)) ||
    ((word_index >= 6'd40) && (word_index <= 6'd55)));

  // Memory requests hold and stay burst aligned
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ));

  a_rd_align :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (rd_addr[5:0] == 6'd0));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_last
  ));

  a_wr_align :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (wr_addr[5:0] == 6'd0));

  // The second beat follows the first with the same address
  a_wr_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_ready && !wr_last |=> wr_valid && wr_last && $stable(
      wr_addr
  ));

  // The per-context job counts neither wrap nor underflow
  a_jobs_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(job_in && job_in_full) && !(job_out && job_out_empty));

  // Once nal_done is given, nothing of the fenced context is offered until the fence ends
  logic fence_done_seen;
  logic fence_over;

  always_ff @(posedge clk) begin
    if (!rst_n || !fence_req) begin
      fence_done_seen <= 1'b0;
    end else if (fence_done) begin
      fence_done_seen <= 1'b1;
    end
  end

  assign fence_over = fence_req && (fence_done || fence_done_seen);

  a_fence_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_over |-> !(evt_valid && (evt_ctx == fence_ctx)));

  a_fence_no_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_over |-> !(slice_busy && (slice_ctx == fence_ctx)));

  a_fence_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_over |-> !(rd_valid && (rd_ctx == fence_ctx)));

  a_fence_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_over |-> !(wr_valid && (wr_ctx == fence_ctx)));

endmodule

bind ntv_nal ntv_nal_check u_nal_check (
    .clk(clk),
    .rst_n(rst_n),
    .stream_ready(stream.ready),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt_kind(evt.kind),
    .evt_bad(evt.bad),
    .word_valid(evt.word_valid),
    .word_ready(evt.word_ready),
    .word_index(evt.word_index),
    .bits_valid(bits.valid),
    .bits_ready(bits.ready),
    .bits_data(bits.data),
    .bits_count(bits.count),
    .bits_last(bits.last),
    .rd_valid(ps_rd.req_valid),
    .rd_ready(ps_rd.req_ready),
    .rd_addr(ps_rd.req_addr),
    .wr_valid(ps_wr.req_valid),
    .wr_ready(ps_wr.req_ready),
    .wr_addr(ps_wr.req_addr),
    .wr_last(ps_wr.req_last),
    .evt_ctx(evt.job.ctx),
    .slice_busy(state == T_SLICE),
    .slice_ctx(cur_job.ctx),
    .rd_ctx(ps_rd.req_ctx),
    .wr_ctx(ps_wr.req_ctx),
    .fence_req(ctxrst.req),
    .fence_ctx(ctxrst.ctx),
    .fence_done(ctxrst.nal_done),
    .job_in(job_in),
    .job_in_full(jobs_held[stream.job.ctx] == '1),
    .job_out(job_out),
    .job_out_empty(jobs_held[cur_job.ctx] == '0)
);
