// Motion vector prediction assertions
module ntv_mvp_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mvp_ready,
    input logic pulse,
    input logic entering_valid,
    input logic step_valid,
    input mb_ctrl_t step_ctrl,
    input mb_ctrl_t ctrl_copy,
    input pic_rec_t pic,
    input pic_rec_t pic_copy,
    input logic refc_valid,
    input logic refc_ready,
    input logic dbf_valid,
    input logic dbf_ready,
    input logic wr_valid,
    input logic wr_ready,
    input logic wr_last,
    input addr_t wr_addr,
    input ctx_t wr_ctx,
    input job_t wr_job,
    input addr_t slot_base,
    input logic [31:0] slot_bytes,
    input logic [5:0] outstanding,
    input logic col_valid,
    input logic col_ready,
    input addr_t col_addr,
    input ctx_t col_ctx,
    input job_t col_job,
    input logic col_held,
    input logic col_pending,
    input logic col_tag_room,
    input logic col_rsp_valid,
    input logic [3:0] col_alloc,
    input logic [3:0] col_head,
    input logic col_alloc_valid,
    input logic col_drop,
    input logic col_tag_valid,
    input logic flush,
    input logic pic_start,
    input logic mbaff,
    input logic [MB_POS_W-1:0] mb_x,
    input logic [MB_POS_W-1:0] mb_y,
    input logic nb_fetch,
    input logic nb_fetched,
    input logic line_rd,
    input logic line_wr,
    input logic col_loading,
    input logic col_beat_kept,
    input logic col_buffer_rd,
    input logic [2:0] col_beat_entry,
    input logic [2:0] col_head_entry,
    input logic mvp_busy,
    input logic [SLICE_SLOT_W-1:0] step_slot,
    input logic list_wr,
    input logic [SLICE_SLOT_W-1:0] list_wr_slot,
    input logic list_queue_push,
    input logic list_queue_room,
    input logic list_queue_pop,
    input logic [SLICE_SLOT_W-1:0] list_queue_slot,
    input logic list_table_wr,
    input logic list_rd,
    input logic list_rd_ready,
    input logic [SLICE_SLOT_W-1:0] list_rd_slot
);

  // Position of the macroblock that last fetched its neighbours
  logic last_valid;
  logic [MB_POS_W-1:0] last_x;
  logic [MB_POS_W-1:0] last_y;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      last_valid <= 1'b0;
    end else if (nb_fetch) begin
      last_valid <= 1'b1;
      last_x <= mb_x;
      last_y <= mb_y;
    end
  end

  // The bottom macroblock of an MBAFF pair follows the top macroblock of its own pair
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    nb_fetch && mbaff && mb_y[0] |-> last_valid && (last_x == mb_x) && (last_y + 1'b1 == mb_y));

  // The neighbour rows arrive within six cycles unless the picture is dropped
  a_nb_fetched :
  assert property (@(posedge clk) disable iff (!rst_n || flush || pic_start)
    nb_fetch |-> ##[1:6] nb_fetched);

  // The one-port neighbour line is never read and written in one cycle
  a_line_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_rd && line_wr));

  // A response beat never lands in the entry being loaded, and a load ends although beats of the
  // other seven entries, at most 56, take the buffer port first
  a_col_head_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_loading && col_beat_kept |-> col_beat_entry != col_head_entry);

  logic col_loading_q;

  always_ff @(posedge clk) begin
    col_loading_q <= rst_n && col_loading;
  end

  a_col_load_ends :
  assert property (@(posedge clk) disable iff (!rst_n || flush || pic_start)
    col_loading && !col_loading_q |-> ##[5:61] !col_loading);

  // List words never rewrite the slice slot of the macroblock in step 1
  a_list_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_wr && mvp_busy |-> list_wr_slot != step_slot);

  // Count the queued list words of each slot
  localparam int unsigned QUEUED_W = 6;

  logic [SLICE_SLOTS-1:0][QUEUED_W-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int slot = 0; slot < SLICE_SLOTS; slot++) begin
        queued[slot] <= queued[slot]
            + QUEUED_W'(list_queue_push && (list_wr_slot == SLICE_SLOT_W'(slot)))
            - QUEUED_W'(list_queue_pop && (list_queue_slot == SLICE_SLOT_W'(slot)));
      end
    end
  end

  // The list word queue never overflows, and a slot is never read while its words wait
  a_list_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) list_queue_push |-> list_queue_room);

  a_list_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_rd && list_rd_ready |-> queued[list_rd_slot] == '0);

  // The list table and the co-located buffer have one port
  a_list_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_table_wr && list_rd && list_rd_ready));

  a_col_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_beat_kept && col_buffer_rd));

  // Motion beats hold until taken or the picture is dropped
  a_refc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    refc_valid && !refc_ready |=> refc_valid);

  a_dbf_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    dbf_valid && !dbf_ready |=> dbf_valid);

  // A write burst holds its address, context and job from its first offer to its last beat
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_ctx
  ) && $stable(
      wr_job
  ));

  a_wr_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_ready && !wr_last |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_ctx
  ) && $stable(
      wr_job
  ) && wr_last);

  // A picture never starts inside a burst of the picture before
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pic_start |-> !wr_valid);

  // Every offered co-located read is reported pending, and none of the picture before is left
  // when a picture starts, so a fence that waits for the report sees every read of its context
  a_col_pending :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> col_pending);

  a_start_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) pic_start |-> !col_pending);

  // Motion writes stay inside the slot
  a_wr_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (wr_addr >= slot_base) && (wr_addr + 40'd64 <= slot_base + addr_t'(slot_bytes))
      && (wr_addr[5:0] == '0));

  // Responses never outnumber bursts
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '1);

  // Ready drops after a pulse into a valid step
  a_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n) pulse && entering_valid |=> !mvp_ready);

  // The local copy of the step control equals the control of step 1 while it holds a macroblock
  a_ctrl_copy :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> ctrl_copy == step_ctrl);

  // So does the local copy of the picture record
  a_pic_copy :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> pic_copy == pic);

  // Nothing is offered in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !mvp_ready && !refc_valid && !dbf_valid && !wr_valid && !col_valid);

  // A co-located read holds its address, context and job, also across a clear, and is burst aligned
  a_col_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid && !col_ready |=> col_valid && $stable(
      col_addr
  ) && $stable(
      col_ctx
  ) && $stable(
      col_job
  ));

  // A read held over a clear has its tag place and keeps ready low
  a_col_held_room :
  assert property (@(posedge clk) disable iff (!rst_n) col_held |-> col_tag_room && !mvp_ready);

  a_col_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> col_addr[5:0] == '0);

  // The co-located entries never overflow, and every response has its burst
  a_col_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_alloc_valid |-> 4'(col_alloc - col_head) < 4'd8);

  a_col_response :
  assert property (@(posedge clk) disable iff (!rst_n) col_rsp_valid |-> col_tag_valid || col_drop);

endmodule

bind ntv_mvp ntv_mvp_check u_mvp_check (
    .clk(clk),
    .rst_n(rst_n),
    .mvp_ready(sync.mvp_ready),
    .pulse(sync.mvp_pulse),
    .entering_valid(sync.step_valid[0]),
    .step_valid(sync.step_valid[1]),
    .step_ctrl(sync.step_ctrl[1]),
    .ctrl_copy(ctrl),
    .pic(sync.pic),
    .pic_copy(pic),
    .refc_valid(to_refc.valid),
    .refc_ready(to_refc.ready),
    .dbf_valid(to_dbf.valid),
    .dbf_ready(to_dbf.ready),
    .wr_valid(motion_wr.req_valid),
    .wr_ready(motion_wr.req_ready),
    .wr_last(motion_wr.req_last),
    .wr_addr(motion_wr.req_addr),
    .wr_ctx(motion_wr.req_ctx),
    .wr_job(motion_wr.req_job),
    .slot_base(slot_base),
    .slot_bytes(ctxtab.entry[sync.pic.ctx].slot_bytes),
    .outstanding(outstanding),
    .col_valid(col_rd.req_valid),
    .col_ready(col_rd.req_ready),
    .col_addr(col_rd.req_addr),
    .col_ctx(col_rd.req_ctx),
    .col_job(col_rd.req_job),
    .col_held(u_col.held_valid),
    .col_pending(sync.mvp_read_pending),
    .col_tag_room(u_col.tag_in_ready),
    .col_rsp_valid(col_rd.rsp_valid),
    .col_alloc(u_col.alloc_ptr),
    .col_head(u_col.head_ptr),
    .col_alloc_valid(u_col.a2_valid),
    .col_drop(u_col.drop_count != '0),
    .col_tag_valid(u_col.tag_valid),
    .flush(sync.flush),
    .pic_start(sync.pic_start),
    .mbaff(sync.pic.mbaff),
    .mb_x(rec.mb_x),
    .mb_y(rec.mb_y),
    .nb_fetch(nb_fetch),
    .nb_fetched(nb_fetched),
    .line_rd(u_nbr.line_rd),
    .line_wr(u_nbr.line_wr),
    .col_loading(u_col.loading),
    .col_beat_kept(u_col.keep_beat),
    .col_buffer_rd(u_col.buffer_rd),
    .col_beat_entry(u_col.tag_head.entry),
    .col_head_entry(u_col.head_entry),
    .mvp_busy(state != ST_IDLE),
    .step_slot(ctrl.slice_slot),
    .list_wr(u_records.ref_wr),
    .list_wr_slot(recbc.slice_slot),
    .list_queue_push(u_records.queue_push),
    .list_queue_room(u_records.queue_room),
    .list_queue_pop(u_records.queue_pop),
    .list_queue_slot(u_records.queue_head.addr[ntv_mvp_pkg::REF_TAB_ADDR_W-1-:ntv_pkg::SLICE_SLOT_W]),
    .list_table_wr(u_records.table_wr),
    .list_rd(u_records.ref_rd),
    .list_rd_ready(u_records.ref_rd_ready),
    .list_rd_slot(u_records.ref_rd_addr[ntv_mvp_pkg::REF_TAB_ADDR_W-1-:ntv_pkg::SLICE_SLOT_W])
);
