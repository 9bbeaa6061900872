// Back end control assertions
module ntv_bectl_check
  import ntv_pkg::*;
#(
    localparam int unsigned SYNC_COPIES = 5
) (
    input logic clk,
    input logic rst_n,
    input logic pulse,
    input logic [SYNC_COPIES-1:0] pulse_copy,
    input logic [SYNC_COPIES-1:0] stage_ready,
    input logic mvp_ready,
    input logic refc_read_pending,
    input logic mvp_read_pending,
    input logic idle,
    input logic pic_start,
    input logic flush,
    input logic flush_timeout,
    input logic picture_in,
    input logic watchdog_fire,
    input logic bad_record,
    input logic fence_hit,
    input logic fetch_error,
    input logic picdone,
    input logic report_due,
    input logic [BE_STEPS-1:0] step_valid,
    input logic bc_valid,
    input bc_kind_e bc_kind,
    input logic rd_req_valid,
    input logic rd_req_ready,
    input addr_t rd_req_addr,
    input ctx_t rd_req_ctx,
    input logic fence_req,
    input ctx_t fence_ctx,
    input logic be_done,
    input logic picq_ready,
    input logic staged,
    input logic fetch_start,
    input logic [31:0] start_offset,
    input logic [31:0] start_rd,
    input logic [31:0] start_wr
);

  // Offset within the published span [read, write] of a ring
  function automatic logic published(input logic [31:0] offset, input logic [31:0] read,
                                     input logic [31:0] write);
    if (read <= write) begin
      return (offset >= read) && (offset <= write);
    end
    return (offset >= read) || (offset <= write);
  endfunction

  // Pulse, picture start and flush never meet
  a_pulse_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(pulse && (pic_start || flush)));

  // Every stage copy of the pulse equals the own copy
  a_pulse_copies :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_copy == {SYNC_COPIES{pulse}});

  // No pulse while a stage is not ready
  a_pulse_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |-> (&stage_ready));

  // A raised ready holds until the pulse or a flush, so the one-cycle-old decision stands
  for (genvar copy = 0; copy < SYNC_COPIES; copy++) begin : g_ready
    a_ready_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_ready[copy] && !pulse && !flush |=> stage_ready[copy]);
  end

  // Pulses are two cycles apart, and none follows a flush or a picture start at once
  a_pulse_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pulse || flush || pic_start |=> !pulse);

  // A picture starts on an empty pipeline, and after ntv_mvp has finished every burst of the picture before
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pic_start |-> (step_valid == '0));

  a_start_mvp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pic_start |-> mvp_ready);

  // No reference or co-located read of an earlier picture waits when the back end is idle or a
  // picture starts, so a fence never ends ahead of one
  a_idle_no_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle || pic_start |-> !refc_read_pending && !mvp_read_pending);

  // No ring record read of the fenced context is offered once the back end is done with it
  a_fence_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_req && be_done |-> !(rd_req_valid && (rd_req_ctx == fence_ctx)));

  // Macroblock words never share a cycle with a pulse
  a_mb_word_between_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_valid && (bc_kind inside {BC_MB_HEADER, BC_MB_MVD, BC_MB_COEF, BC_MB_PCM, BC_CONCEAL})
    |-> !pulse);

  // No macroblock word while one is staged
  a_no_word_when_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
    bc_valid && (bc_kind == BC_MB_HEADER) |-> !staged);

  // Read request holds until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ));

  // Bursts are 64-byte aligned
  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid |-> (rd_req_addr[5:0] == '0));

  // A picture never starts ahead of the write pointer, so the read pointer never passes it
  a_start_published :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> published(
      start_offset, start_rd, start_wr
  ));

  // Only a picture that has reached the stages is flushed, so ntv_dbf always has one to report
  a_flush_started :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> picture_in);

  // A give-up of the back end itself is marked only for the watchdog or an unparsable record
  a_timeout_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_timeout |-> flush && (watchdog_fire || bad_record) && !fence_hit && !fetch_error);

  // Every report answers a picture start
  a_report_due :
  assert property (@(posedge clk) disable iff (!rst_n) picdone |-> report_due);

  // Nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !picq_ready && !rd_req_valid);

endmodule

bind ntv_bectl ntv_bectl_check u_bectl_check (
    .clk(clk),
    .rst_n(rst_n),
    .pulse(pulse),
    .pulse_copy({pulse_mvp, pulse_inter, pulse_itq, pulse_intra, pulse_dbf}),
    .stage_ready({
      sync.mvp_ready, sync.inter_ready, sync.itq_ready, sync.intra_ready, sync.dbf_ready
    }),
    .mvp_ready(sync.mvp_ready),
    .refc_read_pending(sync.refc_read_pending),
    .mvp_read_pending(sync.mvp_read_pending),
    .idle(state == ST_IDLE),
    .pic_start(sync.pic_start),
    .flush(flush),
    .flush_timeout(flush_timeout),
    .picture_in((state != ST_IDLE) && (state != ST_START) && (state != ST_PIC)),
    .watchdog_fire(watchdog_fire),
    .bad_record(bad_record),
    .fence_hit(fence_hit),
    .fetch_error(fetch_error),
    .picdone(picdone.valid),
    .report_due(report_due),
    .step_valid(step_valid),
    .bc_valid(bc_valid),
    .bc_kind(bc_kind),
    .rd_req_valid(rec_rd.req_valid),
    .rd_req_ready(rec_rd.req_ready),
    .rd_req_addr(rec_rd.req_addr),
    .rd_req_ctx(rec_rd.req_ctx),
    .fence_req(ctxrst.req),
    .fence_ctx(ctxrst.ctx),
    .be_done(be_done),
    .picq_ready(picq.ready),
    .staged(staged),
    .fetch_start(fetch_start),
    .start_offset(head_entry.ring_offset),
    .start_rd(rd_ptr[head_entry.ctx]),
    .start_wr(ring.wr_ptr[head_entry.ctx])
);
