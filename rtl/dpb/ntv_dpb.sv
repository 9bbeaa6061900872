// Picture manager
module ntv_dpb
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_fe_evt_if.dpb evt,
    ntv_recw_if.source recw,
    ntv_slice_res_if.dpb slice_res,
    ntv_cmpl_if.dpb cmpl,
    ntv_picdone_if.listener picdone,
    ntv_mem_wr_if.client desc_wr,
    ntv_ctxtab_if.user ctxtab,
    ntv_ctxrst_if.dpb ctxrst
);

  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned PEND_W = 6;

  dpb_state_e state;
  dpb_state_e after_end;
  dpb_state_e after_accept;
  dpb_state_e after_fill;

  // Current job and context
  job_desc_t job;
  ctx_t ctx;
  ctx_t loaded_ctx;
  logic loaded_valid;
  logic [SLOT_W-1:0] walk;

  // Latched slice event
  slice_ctl_t sl;
  slice_rec_t srec;
  logic sbad;

  // Open picture
  logic pic_open;
  logic pic_second;
  slice_ctl_t pic;
  logic [SLOT_W-1:0] pic_slot;
  logic [SLOT_W-1:0] pic_entry;
  serial_t pic_serial;
  poc_t pic_poc_top;
  poc_t pic_poc_bottom;
  logic [31:0] pic_frame_num_offset;
  logic [31:0] pic_poc_msb;
  logic [16:0] pic_mbs;
  logic [16:0] expected_mb;
  logic [15:0] pic_errmb;
  logic [15:0] pic_slices;
  logic [15:0] pic_bad;
  logic [15:0] slice_num;
  mb_addr_t last_first_mb;
  logic [PEND_W-1:0] results_due;
  ctx_t due_ctx;
  logic [5:0] mmco_index;
  logic [5:0] word_count;

  // Context view
  ctx_entry_t centry;
  logic [5:0] slot_count;
  assign centry = ctxtab.entry[ctx];
  assign slot_count = 6'(centry.slots);

  // Table, context state and slot flags
  dpb_entry_t [MAX_SLOTS-1:0] table_q;
  ctx_state_t cs;
  logic [NUM_CTX-1:0][MAX_SLOTS-1:0] recon;
  logic [NUM_CTX-1:0][MAX_SLOTS-1:0] out_wait;
  logic [NUM_CTX-1:0][MAX_SLOTS-1:0] desc_wait;
  logic [NUM_CTX-1:0][MAX_SLOTS-1:0] released;
  logic [NUM_CTX-1:0][MAX_SLOTS-1:0] pair_wait;
  logic table_fresh;
  logic scan_fresh;
  logic bump_found;
  logic bump_current;
  logic bump_now;
  logic free_found;
  logic [SLOT_W-1:0] free_entry;
  logic [SLOT_W-1:0] free_slot;
  logic recent_found;
  logic [SLOT_W-1:0] recent_entry;
  logic second_field;
  logic gap_present;
  logic gap_done;
  logic mmco_bad;
  logic out_push;
  out_entry_t out_in;
  logic out_in_ready;
  logic out_pop;
  out_entry_t out_head;
  logic poc_done;
  logic desc_first_sent;
  logic desc_skipped;
  logic fence_own;
  logic desc_sent;
  logic desc_done;
  ctx_t desc_done_ctx;
  logic [SLOT_W-1:0] desc_done_slot;

  ntv_dpb_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .ctx(ctx),
      .loaded_ctx(loaded_ctx),
      .job(job),
      .walk(walk),
      .sl(sl),
      .pic(pic),
      .pic_open(pic_open),
      .pic_second(pic_second),
      .pic_entry(pic_entry),
      .pic_slot(pic_slot),
      .pic_serial(pic_serial),
      .pic_poc_top(pic_poc_top),
      .pic_poc_bottom(pic_poc_bottom),
      .pic_poc_msb(pic_poc_msb),
      .pic_frame_num_offset(pic_frame_num_offset),
      .pic_errmb(pic_errmb),
      .pic_mbs(pic_mbs),
      .mmco_index(mmco_index),
      .slot_count(slot_count),
      .poc_done(poc_done),
      .rec_moved(!recw.valid || recw.ready),
      .desc_sent(desc_sent),
      .out_ready(out_in_ready),
      .out_push(out_push),
      .out_entry(out_in),
      .popped(out_pop),
      .popped_entry(out_head),
      .picdone_valid(picdone.valid),
      .picdone_info(picdone.info),
      .desc_done(desc_done),
      .desc_done_ctx(desc_done_ctx),
      .desc_done_slot(desc_done_slot),
      .fence_done(ctxrst.dpb_done),
      .fence_ctx(ctxrst.ctx),
      .table_q(table_q),
      .cs(cs),
      .recon(recon),
      .out_wait(out_wait),
      .desc_wait(desc_wait),
      .released(released),
      .pair_wait(pair_wait),
      .table_fresh(table_fresh),
      .scan_fresh(scan_fresh),
      .bump_found(bump_found),
      .bump_current(bump_current),
      .bump_now(bump_now),
      .free_found(free_found),
      .free_entry(free_entry),
      .free_slot(free_slot),
      .recent_found(recent_found),
      .recent_entry(recent_entry),
      .second_field(second_field),
      .gap_present(gap_present),
      .gap_done(gap_done),
      .mmco_bad(mmco_bad)
  );

  // Reference lists
  logic list_start;
  logic list_done;
  logic list_busy;
  ref_entry_t [1:0][MAX_REFS-1:0] lists;
  logic list_substituted;
  assign list_start = (state == M_LIST) && !list_busy;

  ntv_dpb_list u_list (
      .clk(clk),
      .rst_n(rst_n),
      .start(list_start),
      .table_in(table_q),
      .ctl(sl),
      .cur_poc((pic_poc_top < pic_poc_bottom) ? pic_poc_top : pic_poc_bottom),
      .done(list_done),
      .lists(lists),
      .substituted(list_substituted)
  );

  // Picture order count of the new picture
  logic poc_busy;
  poc_t poc_top_new;
  poc_t poc_bottom_new;
  logic [31:0] poc_msb;
  logic [31:0] frame_num_offset;

  ntv_dpb_poc u_poc (
      .clk(clk),
      .rst_n(rst_n),
      .start((state == M_POC) && !poc_busy),
      .sl(sl),
      .cs(cs),
      .poc_offset_req(evt.poc_offset_req),
      .poc_offset_index(evt.poc_offset_index),
      .poc_offset(evt.poc_offset),
      .done(poc_done),
      .poc_top(poc_top_new),
      .poc_bottom(poc_bottom_new),
      .poc_msb(poc_msb),
      .frame_num_offset(frame_num_offset)
  );

  // First slice of a new picture (H.264 7.4.1.2.4); no ASO, so macroblock 0 also starts one
  logic new_picture;
  assign new_picture = !pic_open || (srec.first_mb == '0) || (sl.frame_num != pic.frame_num) ||
      (sl.pps_id != pic.pps_id) || (sl.field_pic != pic.field_pic) ||
      (sl.bottom_field != pic.bottom_field) || ((sl.nal_ref_idc == 2'd0) != (pic.nal_ref_idc == 2'd0)) ||
      (sl.poc_lsb != pic.poc_lsb) || (sl.delta_poc_bottom != pic.delta_poc_bottom) ||
      (sl.delta_poc0 != pic.delta_poc0) || (sl.delta_poc1 != pic.delta_poc1) || (sl.idr != pic.idr) ||
      (sl.idr && (sl.idr_pic_id != pic.idr_pic_id));

  // A sequence the context cannot hold is unsupported
  logic seq_fits;
  assign seq_fits = sl.seq.usable && ((7'(sl.seq.max_num_ref_frames) + 7'd2) <= 7'(centry.slots)) &&
      (sl.seq.slot_bytes_needed <= centry.slot_bytes);

  // A first field still unpaired when its context starts another picture or flushes
  logic fill_due;
  assign fill_due = cs.field_open && table_q[cs.field_entry].used;

  // Records to the macroblock decoder
  logic [16:0] gap_end;
  rec_sel_e rec_select;

  assign gap_end = ((state == M_END_CONCEAL) || (state == M_FILL_CONCEAL)) ? pic_mbs : 17'(srec.first_mb);

  always_comb begin
    case (state)
      M_PIC_REC, M_FILL_REC: rec_select = REC_SEL_PIC;
      M_CONCEAL, M_END_CONCEAL, M_FILL_CONCEAL:
      rec_select = table_fresh ? REC_SEL_CONCEAL : REC_SEL_NONE;
      M_WORD0: rec_select = REC_SEL_WORD0;
      M_WORDS_SCALING, M_WORDS_WEIGHT: rec_select = REC_SEL_PASS;
      M_WORDS_LIST: rec_select = REC_SEL_LIST;
      M_END_REC: rec_select = REC_SEL_END;
      default: rec_select = REC_SEL_NONE;
    endcase
  end

  ntv_dpb_rec u_rec (
      .select(rec_select),
      .word_count(word_count),
      .recw(recw),
      .word_valid(evt.word_valid),
      .word_data(evt.word_data),
      .word_ready(evt.word_ready),
      .ctx(ctx),
      .job(job.job),
      .pic(pic),
      .pic_second(pic_second),
      .pic_slot(pic_slot),
      .pic_serial(pic_serial),
      .pic_poc_top(pic_poc_top),
      .pic_poc_bottom(pic_poc_bottom),
      .expected_mb(expected_mb),
      .gap_end(gap_end),
      .recent_found(recent_found),
      .recent(table_q[recent_entry]),
      .conceal_own(state == M_FILL_CONCEAL),
      .own(table_q[pic_entry]),
      .pic_errmb(pic_errmb),
      .pic_slices(pic_slices),
      .pic_bad(pic_bad),
      .srec(srec),
      .slice_num(slice_num),
      .lists(lists)
  );

  // Picture descriptors and the missing field of an unpaired first field
  slice_ctl_t fill_pic;

  ntv_dpb_desc u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .table_fresh(table_fresh),
      .ctx(ctx),
      .job(job.job),
      .centry(centry),
      .pic(pic),
      .pic_second(pic_second),
      .pic_slot(pic_slot),
      .pic_serial(pic_serial),
      .entry(table_q[pic_entry]),
      .desc_wr(desc_wr),
      .fence_own(fence_own),
      .skipped(desc_skipped),
      .first_sent(desc_first_sent),
      .sent(desc_sent),
      .done(desc_done),
      .done_ctx(desc_done_ctx),
      .done_slot(desc_done_slot),
      .cs(cs),
      .fill_pic(fill_pic)
  );

  // Output queue
  logic [NUM_CTX-1:0] abandoned;
  logic [NUM_CTX-1:0] out_drop_ctx;
  logic [NUM_CTX-1:0] out_queued;

  // PIC entries of an abandoned context, or of the context under a fence, are never written
  always_comb begin
    out_drop_ctx = abandoned;
    if (ctxrst.req) begin
      out_drop_ctx[ctxrst.ctx] = 1'b1;
    end
  end

  ntv_dpb_out #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push(out_push),
      .push_entry(out_in),
      .push_ready(out_in_ready),
      .recon(recon),
      .desc_wait(desc_wait),
      .pic_valid(cmpl.pic_valid),
      .pic(cmpl.pic),
      .pic_ready(cmpl.pic_ready),
      .pic_done(cmpl.pic_done),
      .popped(out_pop),
      .popped_entry(out_head),
      .drop_ctx(out_drop_ctx),
      .queued(out_queued)
  );

  // Verdict on every good slice event; it never waits for data of that slice
  logic overlap;
  logic verdict_due;
  assign overlap = 17'(srec.first_mb) < expected_mb;
  assign fence_own = ctxrst.req && (ctxrst.ctx == ctx);
  assign verdict_due = (state == M_WAIT_RES) && (results_due == '0);
  assign evt.verdict_valid = (state == M_REJECT) || (verdict_due && !overlap && !fence_own);
  assign evt.verdict_accept = (state == M_WAIT_RES);

  // Slice results come back in slice order
  assign slice_res.ready = rst_n;

  // Event intake
  // Events of the fenced context are taken at once: a slice is rejected and a job event is dropped,
  // so ntv_nal can go on and drain the stream data that the fence waits for. The host ends the
  // dropped jobs.
  logic evt_fenced;
  logic fence_slice;
  logic fence_job;
  logic fence_leftover;
  logic job_evt_take;
  logic job_start;
  assign evt_fenced = ctxrst.req && (evt.job.ctx == ctxrst.ctx);
  assign fence_slice = (state == M_IDLE) && evt.valid && (evt.kind == FE_EVT_SLICE) && evt_fenced;
  assign fence_job = (state == M_IDLE) && evt.valid && (evt.kind != FE_EVT_SLICE) && evt_fenced;

  // Job events of other contexts wait only until the fenced context's open picture and slice result
  // are dropped. They are also taken while dpb_done is high, because the fence can wait there for
  // stream data that ntv_nal sends only after such an event.
  assign fence_leftover = fence_own && (pic_open || (results_due != '0));
  assign job_evt_take = (state == M_IDLE) && (evt.kind != FE_EVT_SLICE) && !evt_fenced && !fence_leftover;
  assign job_start = job_evt_take && evt.valid && (evt.kind == FE_EVT_JOB_START);

  // Slice events are taken once their picture is started, so the POC type 1 table still holds
  assign evt.ready = rst_n && (job_evt_take || fence_slice || fence_job || (state == M_ACCEPT));

  // Context reset: clear the context once the manager is idle and its PIC entries are dropped. A
  // fenced job event holds it off for one cycle, so ntv_nal sees the fence on the job it starts and
  // drops that job too. A result of the context that is already offered is taken first, because a
  // valid is never withdrawn and it must not outlast the fence.
  logic result_fenced;
  ctx_t result_owner;
  assign result_fenced = cmpl.job_valid && (result_owner == ctxrst.ctx);
  assign ctxrst.dpb_done = ctxrst.req && (state == M_IDLE) && !out_queued[ctxrst.ctx] && !fence_job &&
      !result_fenced;

  // Job accounting
  logic slice_refused;
  logic slice_repeat;
  job_note_t note;

  assign slice_refused = (state == M_SLICE) && (sbad || !seq_fits);
  assign slice_repeat = (state == M_PIC_CHECK) && pic_open && !new_picture && (srec.first_mb <= last_first_mb);
  assign note.slice_bad = slice_refused || slice_repeat || (verdict_due && overlap);
  assign note.slice_seen = (state == M_SLICE);
  assign note.ended = ((state == M_JOB) && ((job.kind == JOB_OPEN) || (job.kind == JOB_CLOSE))) ||
      (state == M_CLEAR) || (state == M_JOB_END);
  assign note.pic_started = ((state == M_ALLOC) && scan_fresh && free_found) || (state == M_PAIR) ||
      (state == M_FILL);
  assign note.pic_output = out_push;

  // A slot shortage, or a parameter set ntv_nal found unusable, is unsupported
  assign note.unsupported = slice_refused && (!sbad || (!sl.seq.usable && (sl.seq.profile_idc != '0)));

  // A substituted reference, a gap the SPS does not allow, a bad MMCO or a concealed macroblock
  // makes the job CONCEALED
  assign note.concealed = note.slice_bad || ((state == M_LIST) && list_done && list_substituted) ||
      ((state == M_POC) && poc_done && !second_field && !sl.idr && gap_present && !sl.seq.gaps_allowed) ||
      ((state == M_MMCO) && (mmco_index != pic.mmco_count) && mmco_bad) ||
      ((state == M_MARK) && table_fresh && (pic_errmb != '0)) ||
      ((state == M_FILL_CONCEAL) && table_fresh && (!recw.valid || recw.ready));

  ntv_dpb_jobs #(
      .PEND_W(PEND_W)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .start(job_start),
      .start_job(evt.job),
      .job(job.job),
      .note(note),
      .result_in_valid(slice_res.valid),
      .result_in_job(slice_res.result.job),
      .result_in_bad(slice_res.result.bad),
      .picdone_valid(picdone.valid),
      .picdone_info(picdone.info),
      .popped(out_pop),
      .popped_job(out_head.job),
      .fence_ctx(ctxrst.ctx),
      .fence_done(ctxrst.dpb_done),
      .abandoned(abandoned),
      .result_owner(result_owner),
      .result_valid(cmpl.job_valid),
      .result_ready(cmpl.job_ready),
      .result_job(cmpl.job),
      .result_status(cmpl.status),
      .result_slices(cmpl.slices),
      .result_bad(cmpl.bad_slices)
  );

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= M_IDLE;
      after_end <= M_IDLE;
      after_accept <= M_IDLE;
      after_fill <= M_IDLE;
      loaded_valid <= 1'b0;
      loaded_ctx <= '0;
      walk <= '0;
      pic_open <= 1'b0;
      pic_second <= 1'b0;
      results_due <= '0;
      due_ctx <= '0;
      list_busy <= 1'b0;
      poc_busy <= 1'b0;
      ctx <= '0;
      job <= '0;
      word_count <= '0;
      mmco_index <= '0;
      last_first_mb <= '0;
    end else begin
      case (state)
        M_IDLE: begin
          if (fence_slice || fence_job) begin
            // A bad slice event waits for no verdict
            state <= (fence_slice && !evt.bad) ? M_REJECT : M_IDLE;
          end else if (evt.valid && evt.ready) begin
            if (evt.kind == FE_EVT_JOB_START) begin
              job  <= evt.job;
              ctx  <= evt.job.ctx;
              walk <= '0;
              if (loaded_valid && (loaded_ctx != evt.job.ctx)) begin
                state <= M_SAVE;
              end else if (!loaded_valid) begin
                state <= M_LOAD;
              end else begin
                state <= M_JOB;
              end
            end else begin
              after_end <= M_JOB_END;
              state <= pic_open ? M_END_WAIT : M_JOB_END;
            end
          end else if (evt.valid && (evt.kind == FE_EVT_SLICE) && !evt_fenced) begin
            // Slice events are latched here and taken in M_ACCEPT
            sl <= evt.slice;
            srec <= evt.slice_rec;
            sbad <= evt.bad;
            state <= M_SLICE;
          end
        end
        M_ACCEPT: begin
          state <= after_accept;
        end

        // Swap the working table to the job's context
        M_SAVE, M_LOAD: begin
          walk <= walk + 1'b1;
          if (walk == SLOT_W'(MAX_SLOTS - 1)) begin
            state <= (state == M_SAVE) ? M_LOAD : M_LOAD_LAST;
          end
        end
        M_LOAD_LAST: begin
          loaded_ctx <= ctx;
          loaded_valid <= 1'b1;
          state <= M_JOB;
        end

        // Job kinds
        M_JOB: begin
          case (job.kind)
            JOB_FLUSH: begin
              after_fill <= M_FLUSH;
              state <= fill_due ? M_FILL : M_FLUSH;
            end
            default: begin
              state <= M_IDLE;
            end
          endcase
        end
        M_FLUSH: begin
          if (table_fresh && !bump_found) begin
            state <= M_CLEAR;
          end
        end
        M_CLEAR: begin
          state <= M_IDLE;
        end

        // Slice event
        M_SLICE: begin
          if (slice_refused) begin
            // A bad slice loses its macroblocks, even when no picture record follows
            if (pic_open) begin
              pic_bad <= pic_bad + 16'd1;
              pic_slices <= pic_slices + 16'd1;
            end
            after_accept <= sbad ? M_IDLE : M_REJECT;
            state <= M_ACCEPT;
          end else begin
            state <= M_PIC_CHECK;
          end
        end
        M_REJECT: begin
          state <= M_IDLE;
        end
        M_PIC_CHECK: begin
          if (slice_repeat) begin
            // A first macroblock that repeats or goes back is dropped without waiting for results
            pic_bad <= pic_bad + 16'd1;
            pic_slices <= pic_slices + 16'd1;
            after_accept <= M_REJECT;
            state <= M_ACCEPT;
          end else if (pic_open && new_picture) begin
            after_end <= M_PIC_CHECK;
            state <= M_END_WAIT;
          end else if (!pic_open && fill_due && !second_field) begin
            after_fill <= M_PIC_CHECK;
            state <= M_FILL;
          end else if (!pic_open) begin
            pic <= sl;
            pic_mbs <= (17'(sl.seq.width_mbs) * 17'(sl.seq.height_mbs)) >> sl.field_pic;
            state <= M_POC;
          end else begin
            after_accept <= M_WAIT_RES;
            state <= M_ACCEPT;
          end
        end

        M_POC: begin
          poc_busy <= 1'b1;
          if (poc_done) begin
            poc_busy <= 1'b0;
            pic_poc_top <= poc_top_new;
            pic_poc_bottom <= poc_bottom_new;
            pic_poc_msb <= poc_msb;
            pic_frame_num_offset <= frame_num_offset;
            pic_second <= second_field;
            if (second_field) begin
              state <= M_PAIR;
            end else begin
              state <= sl.idr ? M_IDR : (gap_present ? M_GAP_SLIDE : M_ALLOC);
            end
          end
        end

        // Non-existing frames of a frame number gap: slide, bump while full, add
        M_GAP_SLIDE: begin
          if (table_fresh) begin
            state <= gap_done ? M_ALLOC : M_GAP_BUMP;
          end
        end
        M_GAP_BUMP: begin
          if (table_fresh && !bump_now) begin
            state <= M_GAP_ADD;
          end
        end
        M_GAP_ADD: begin
          if (table_fresh) begin
            state <= M_GAP_SLIDE;
          end
        end
        M_IDR: begin
          state <= M_IDR_OUT;
        end
        M_IDR_OUT: begin
          if (table_fresh && !bump_found) begin
            state <= M_ALLOC;
          end
        end
        M_BUMP: begin
          if (table_fresh && ((bump_current && out_in_ready) || (!bump_current && !bump_now))) begin
            state <= M_END_REC;
          end
        end
        M_ALLOC: begin
          if (scan_fresh && free_found) begin
            pic_slot <= free_slot;
            pic_entry <= free_entry;
            pic_serial <= cs.serial + 1'b1;
            pic_open <= 1'b1;
            state <= M_PIC_REC;
          end
        end

        // The second field, decoded or concealed, goes to its first field's slot and entry
        M_PAIR, M_FILL: begin
          pic_slot <= table_q[cs.field_entry].slot;
          pic_entry <= cs.field_entry;
          pic_serial <= table_q[cs.field_entry].serial;
          pic_open <= (state == M_PAIR);
          state <= (state == M_PAIR) ? M_PIC_REC : M_FILL_LOAD;
        end

        // Conceal the missing field of an unpaired first field from the field that is present
        M_FILL_LOAD: begin
          pic <= fill_pic;
          pic_second <= 1'b1;
          pic_poc_top <= table_q[cs.field_entry].poc_top;
          pic_poc_bottom <= table_q[cs.field_entry].poc_bottom;
          pic_mbs <= (17'(fill_pic.seq.width_mbs) * 17'(fill_pic.seq.height_mbs)) >> 1;
          state <= M_FILL_REC;
        end
        M_FILL_REC: begin
          if (recw.ready) begin
            state <= M_FILL_CONCEAL;
          end
        end
        M_FILL_CONCEAL: begin
          if (table_fresh && (!recw.valid || recw.ready)) begin
            pic_errmb <= 16'(pic_mbs);
            expected_mb <= pic_mbs;
            after_end <= after_fill;
            state <= M_END_REC;
          end
        end

        M_PIC_REC: begin
          if (recw.ready) begin
            after_accept <= M_WAIT_RES;
            state <= M_ACCEPT;
          end
        end

        // Earlier slices report before the gap in front of this one is known
        M_WAIT_RES: begin
          if (verdict_due && overlap) begin
            // Overlapping slices are dropped as bad
            pic_bad <= pic_bad + 16'd1;
            pic_slices <= pic_slices + 16'd1;
            state <= M_REJECT;
          end else if (verdict_due) begin
            last_first_mb <= srec.first_mb;
            state <= M_CONCEAL;
          end
        end
        M_CONCEAL: begin
          if (table_fresh && (!recw.valid || recw.ready)) begin
            pic_errmb <= pic_errmb + 16'(gap_end - expected_mb);
            expected_mb <= gap_end;
            state <= M_LIST;
          end
        end
        M_LIST: begin
          list_busy <= 1'b1;
          if (list_done) begin
            list_busy <= 1'b0;
            state <= M_WORD0;
          end
        end
        M_WORD0: begin
          if (recw.ready) begin
            word_count <= 6'd1;
            state <= M_WORDS_SCALING;
          end
        end
        M_WORDS_SCALING: begin
          if (recw.valid && recw.ready) begin
            word_count <= word_count + 6'd1;
            if (word_count == 6'd7) begin
              state <= M_WORDS_LIST;
            end
          end
        end
        M_WORDS_LIST: begin
          if (recw.ready) begin
            word_count <= word_count + 6'd1;
            if (word_count == 6'd39) begin
              state <= M_WORDS_WEIGHT;
            end
          end
        end
        M_WORDS_WEIGHT: begin
          if (recw.valid && recw.ready) begin
            word_count <= word_count + 6'd1;
            if (word_count == 6'd55) begin
              slice_num <= slice_num + 16'd1;
              pic_slices <= pic_slices + 16'd1;
              state <= M_IDLE;
            end
          end
        end

        // Picture end: conceal the tail, mark, write the end record and descriptor
        M_END_WAIT: begin
          if (results_due == '0) begin
            state <= M_END_CONCEAL;
          end
        end
        M_END_CONCEAL: begin
          if (table_fresh && (!recw.valid || recw.ready)) begin
            pic_errmb <= pic_errmb + 16'(gap_end - expected_mb);
            expected_mb <= gap_end;
            mmco_index <= '0;
            state <= (pic.nal_ref_idc != 2'd0) && pic.adaptive_marking && !pic.idr ? M_MMCO : M_MARK;
          end
        end
        M_MMCO: begin
          if (mmco_index == pic.mmco_count) begin
            state <= M_MARK;
          end else begin
            mmco_index <= mmco_index + 6'd1;
          end
        end
        M_MARK: begin
          if (table_fresh) begin
            state <= M_SWEEP;
          end
        end
        M_SWEEP: begin
          // A second field never bumps
          state <= pic_second ? M_END_REC : M_BUMP;
        end
        M_END_REC: begin
          if (recw.ready) begin
            state <= M_DESC0;
          end
        end
        M_DESC0: begin
          if (desc_skipped) begin
            pic_open <= 1'b0;
            state <= after_end;
          end else if (desc_first_sent) begin
            state <= M_DESC1;
          end
        end
        M_DESC1: begin
          if (desc_sent) begin
            pic_open <= 1'b0;
            state <= after_end;
          end
        end
        default: begin
          state <= M_IDLE;
        end
      endcase

      // Start the counts of a new picture or field
      if (note.pic_started) begin
        expected_mb <= '0;
        pic_errmb <= '0;
        pic_slices <= '0;
        pic_bad <= '0;
        slice_num <= '0;
      end

      // Slice records sent against results received
      if (state == M_WORDS_WEIGHT && recw.valid && recw.ready && word_count == 6'd55) begin
        if (!(slice_res.valid && slice_res.ready)) begin
          results_due <= results_due + 1'b1;
        end
        due_ctx <= ctx;
      end else if (slice_res.valid && slice_res.ready && (results_due != '0)) begin
        results_due <= results_due - 1'b1;
      end
      if (slice_res.valid && slice_res.ready) begin
        expected_mb <= 17'(slice_res.result.first_mb) + slice_res.result.mb_count;
        if (slice_res.result.bad) begin
          pic_bad <= pic_bad + 16'd1;
        end
      end

      // Context reset: waits on the reset context's back end or slice results are given up,
      // because the fence drops that work
      if (fence_own && ((state == M_WAIT_RES) || (state == M_END_WAIT) || (state == M_ALLOC))) begin
        pic_open <= 1'b0;
        // The slice already taken is rejected, so ntv_nal skips its words and data
        state <= (state == M_WAIT_RES) ? M_REJECT : M_IDLE;
      end
      // Drop the fenced context's open picture between events, so other contexts can start jobs
      if (fence_own && (state == M_IDLE)) begin
        pic_open <= 1'b0;
      end
      // Forget the slice result that ntv_mbsyn drops at the fence, whatever context is loaded
      if (ctxrst.req && (due_ctx == ctxrst.ctx) && (results_due != '0)) begin
        results_due <= '0;
      end
      // Drop the picture the fenced job left open, so the next job does not close it
      if (ctxrst.dpb_done && (ctx == ctxrst.ctx)) begin
        pic_open <= 1'b0;
      end
    end
  end

  // Unused fields
  logic unused;
  assign unused = ^{sl.sps_id, job, pic, cs, out_head, centry, out_wait, released, pair_wait, list_start};

endmodule
