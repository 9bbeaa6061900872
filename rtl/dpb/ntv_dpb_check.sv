// Picture manager assertions
module ntv_dpb_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic evt_valid,
    input logic evt_ready,
    input fe_evt_e evt_kind,
    input logic evt_bad,
    input ctx_t evt_ctx,
    input logic idle,
    input logic fence_req,
    input ctx_t fence_ctx,
    input logic fence_done,
    input logic verdict_valid,
    input logic word_ready,
    input logic recw_valid,
    input logic recw_ready,
    input ctx_t recw_ctx,
    input beat_t recw_data,
    input logic recw_first,
    input logic recw_last,
    input logic pic_valid,
    input logic pic_ready,
    input cpl_entry_t pic,
    input logic job_valid,
    input logic job_ready,
    input job_t job,
    input ctx_t job_owner,
    input logic desc_valid,
    input logic desc_ready,
    input ctx_t desc_ctx,
    input addr_t desc_addr,
    input logic desc_last,
    input logic alloc,
    input logic alloc_used,
    input logic alloc_recon,
    input logic alloc_out_wait,
    input logic alloc_desc_wait,
    input logic alloc_released,
    input logic desc_sent,
    input logic [1:0] desc_sent_count,
    input logic desc_done,
    input logic [1:0] desc_done_count,
    input logic alloc_in_range,
    input logic pair,
    input logic pair_used,
    input logic [1:0] pair_fields,
    input logic [1:0] pair_expected,
    input logic pair_out_wait,
    input logic push,
    input logic push_open_field,
    input logic pair_wait_recon,
    input logic pic_open,
    input logic results_due,
    input logic pic_valid_dropped,
    input logic gap_walk,
    input logic gap_step,
    input logic picdone_valid,
    input logic picdone_job_active,
    input logic picdone_job_started
);

  // Nothing is accepted in reset
  a_evt_reset :
  assert property (@(posedge clk) !rst_n |-> !evt_ready);

  // A fence drops the job events of its own context, and never in the cycle of dpb_done
  a_fence_own_jobs_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && fence_req && evt_valid && (evt_kind != FE_EVT_SLICE) && (evt_ctx == fence_ctx) |->
    evt_ready && !fence_done ##1 idle);

  a_fence_other_jobs_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && fence_req && evt_valid && (evt_kind != FE_EVT_SLICE) && (evt_ctx != fence_ctx) |-> ##[0:1] evt_ready);

  // Every good slice event gets exactly one verdict before the next event or record word
  logic verdict_due;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_due <= 1'b0;
    end else if (evt_valid && evt_ready && (evt_kind == FE_EVT_SLICE) && !evt_bad) begin
      verdict_due <= 1'b1;
    end else if (verdict_valid) begin
      verdict_due <= 1'b0;
    end
  end

  a_verdict_once :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> verdict_due);

  a_verdict_first :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_due |-> !evt_ready && !word_ready);

  // Records, PIC entries, job results and descriptor writes hold until taken
  a_recw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    recw_valid && !recw_ready |=> recw_valid && $stable(
      recw_data
  ) && $stable(
      recw_first
  ) && $stable(
      recw_last
  ));

  a_pic_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pic_valid && !pic_ready |=> pic_valid && $stable(
      pic
  ));

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_addr
  ) && $stable(
      desc_last
  ));

  a_desc_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_valid && desc_ready && !desc_last |=> desc_valid && desc_last && $stable(
      desc_addr
  ));

  a_desc_align :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> (desc_addr[5:0] == 6'd0));

  // A slot is allocated only when unreferenced, output, reconstructed and not read
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc |-> !alloc_used && alloc_recon && !alloc_out_wait && !alloc_desc_wait && !alloc_released &&
    alloc_in_range);

  // A slot has at most one descriptor write in flight per field, and every response has its write
  a_desc_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_sent |-> (desc_sent_count < 2'd2));

  a_desc_count_write :
  assert property (@(posedge clk) disable iff (!rst_n) desc_done |-> (desc_done_count != '0));

  // A second field, decoded or concealed, joins a stored first field that has not been output
  a_pair_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    pair |-> pair_used && (pair_fields == pair_expected) && !pair_out_wait);

  // A slot whose first field report is still due is never reconstructed
  a_pair_wait_recon :
  assert property (@(posedge clk) disable iff (!rst_n) !pair_wait_recon);

  // The open picture and the slice results due are kept once for all contexts. That is exact
  // only if every job starts with no picture open and no result due, because jobs never interleave.
  a_job_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid && evt_ready && (evt_kind == FE_EVT_JOB_START) |-> !pic_open && !results_due);

  // No PIC entry is offered for a context that was abandoned or is under a fence, unless it was
  // offered before
  logic pic_offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_offered <= 1'b0;
    end else begin
      pic_offered <= pic_valid && !pic_ready;
    end
  end

  a_no_dropped_pic :
  assert property (@(posedge clk) disable iff (!rst_n) pic_valid && !pic_offered |-> !pic_valid_dropped);

  // Once dpb_done has risen, nothing of the fenced context is offered while the fence is held, and
  // no result of it follows in the cycle after the fence
  logic fence_done_seen;
  logic fence_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n || !fence_req) begin
      fence_done_seen <= 1'b0;
    end else if (fence_done) begin
      fence_done_seen <= 1'b1;
    end
  end

  assign fence_quiet = fence_done || (fence_req && fence_done_seen);

  a_fence_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_quiet |-> !(recw_valid && (recw_ctx == fence_ctx)) &&
    !(desc_valid && (desc_ctx == fence_ctx)) && !(pic_valid && (pic.ctx == 8'(fence_ctx))) &&
    !(job_valid && (job_owner == fence_ctx)));

  // A descriptor write of the fenced context starts only before the fence
  logic desc_offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_offered <= 1'b0;
    end else begin
      desc_offered <= desc_valid && !desc_ready && !desc_last;
    end
  end

  a_fence_no_new_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_req && desc_valid && !desc_last && (desc_ctx == fence_ctx) |-> desc_offered);

  a_fence_no_late_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_quiet |=> !(job_valid && (job_owner == $past(
      fence_ctx
  ))));

  // A picture report names a picture its job started, unless a fence has already ended the job
  a_report_started :
  assert property (@(posedge clk) disable iff (!rst_n)
    picdone_valid && picdone_job_active |-> picdone_job_started);

  // An open first field is never output
  a_open_field_kept :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !push_open_field);

  // A frame_num gap walks at most 16 + 32 + 1 frames up to its skip and 33 after it
  localparam int unsigned GAP_STEPS_MAX = 16 + 2 * MAX_SLOTS + 2;
  logic [7:0] gap_steps;

  always_ff @(posedge clk) begin
    if (!rst_n || !gap_walk) begin
      gap_steps <= '0;
    end else if (gap_step && (gap_steps != '1)) begin
      gap_steps <= gap_steps + 8'd1;
    end
  end

  a_gap_walk_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) gap_steps <= 8'(GAP_STEPS_MAX));

endmodule

bind ntv_dpb ntv_dpb_check u_dpb_check (
    .clk(clk),
    .rst_n(rst_n),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt_kind(evt.kind),
    .evt_bad(evt.bad),
    .evt_ctx(evt.job.ctx),
    .idle(state == M_IDLE),
    .fence_req(ctxrst.req),
    .fence_ctx(ctxrst.ctx),
    .fence_done(ctxrst.dpb_done),
    .verdict_valid(evt.verdict_valid),
    .word_ready(evt.word_ready),
    .recw_valid(recw.valid),
    .recw_ready(recw.ready),
    .recw_ctx(recw.ctx),
    .recw_data(recw.data),
    .recw_first(recw.first),
    .recw_last(recw.last),
    .pic_valid(cmpl.pic_valid),
    .pic_ready(cmpl.pic_ready),
    .pic(cmpl.pic),
    .job_valid(cmpl.job_valid),
    .job_ready(cmpl.job_ready),
    .job(cmpl.job),
    .job_owner(u_jobs.owner[cmpl.job]),
    .desc_valid(desc_wr.req_valid),
    .desc_ready(desc_wr.req_ready),
    .desc_ctx(desc_wr.req_ctx),
    .desc_addr(desc_wr.req_addr),
    .desc_last(desc_wr.req_last),
    .alloc((state == M_ALLOC) && scan_fresh && free_found),
    .alloc_used(table_q[free_entry].used),
    .alloc_recon(recon[ctx][free_slot]),
    .alloc_out_wait(out_wait[ctx][free_slot]),
    .alloc_desc_wait(desc_wait[ctx][free_slot]),
    .alloc_released(released[ctx][free_slot]),
    .desc_sent(desc_sent),
    .desc_sent_count(u_table.desc_count[ctx][pic_slot]),
    .desc_done(desc_done),
    .desc_done_count(u_table.desc_count[desc_done_ctx][desc_done_slot]),
    .alloc_in_range(6'(free_slot) < slot_count),
    .pair((state == M_PAIR) || (state == M_FILL)),
    .pair_used(table_q[cs.field_entry].used),
    .pair_fields(table_q[cs.field_entry].fields),
    .pair_expected(cs.field_bottom ? 2'b10 : 2'b01),
    .pair_out_wait(out_wait[ctx][table_q[cs.field_entry].slot]),
    .push(out_push),
    .push_open_field(pic_open && !pic_second && pic.field_pic && (out_in.slot == pic_slot)),
    .pair_wait_recon((pair_wait & recon) != '0),
    .pic_open(pic_open),
    .results_due(results_due != '0),
    .pic_valid_dropped(out_drop_ctx[ctx_t'(cmpl.pic.ctx)]),
    .gap_walk((state == M_GAP_SLIDE) || (state == M_GAP_BUMP) || (state == M_GAP_ADD)),
    .gap_step((state == M_GAP_ADD) && table_fresh),
    .picdone_valid(picdone.valid),
    .picdone_job_active(u_jobs.active[picdone.info.job]),
    .picdone_job_started((u_jobs.owner[picdone.info.job] == picdone.info.ctx) &&
                         (u_jobs.pics[picdone.info.job] != '0))
);
