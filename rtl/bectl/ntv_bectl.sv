// Back end control
module ntv_bectl
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_picq_if.sink picq,
    ntv_ring_if.be ring,
    ntv_mem_rd_if.client rec_rd,
    ntv_ctxtab_if.user ctxtab,
    ntv_sync_if.ctl sync,
    ntv_recbc_if.source recbc,
    ntv_picdone_if.listener picdone,
    ntv_ctxrst_if.bectl ctxrst
);

  localparam int unsigned WATCHDOG_W = $clog2(BE_WATCHDOG_CYCLES + 1);
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned SLICE_QP_LSB = 88;  // slice_qp within slice_rec_t

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_PIC,
    ST_RECORD,
    ST_SLICE,
    ST_MB_WORDS,
    ST_CONCEAL,
    ST_DRAIN,
    ST_DONE_WAIT
  } state_e;

  state_e state;

  // Current picture
  ctx_t cur_ctx;
  logic [MB_ADDR_W-1:0] last_mb_addr;
  logic flushed;
  logic report_due;

  // Ring reader
  logic fetch_start;
  logic fetch_run;
  logic fetch_idle;
  logic fetch_error;
  logic head_valid;
  beat_t head_data;
  logic [31:0] head_next_offset;
  logic head_pop;
  addr_t ring_base;
  logic [31:0] ring_bytes;

  // Head word fields
  rec_kind_e head_kind;
  logic [7:0] head_words;
  mb_rec_t head_mb;
  qp_t head_slice_qp;
  conceal_rec_t head_conceal;
  pic_rec_t head_pic;

  // Record in progress
  logic [INDEX_W-1:0] word_index;
  logic [INDEX_W-1:0] record_words;
  mb_class_e record_class;
  logic [SLICE_SLOT_W-1:0] cur_slot;
  logic [SLICE_SLOT_W-1:0] new_slot;
  logic slot_busy;
  qp_t last_qp;

  // Conceal run
  conceal_rec_t conceal_rec;
  conceal_rec_t conceal_word;
  logic [15:0] conceal_left;

  // Position of the next macroblock in decoding order
  mb_addr_t next_addr;
  logic [MB_POS_W-1:0] next_x;
  logic [MB_POS_W-1:0] next_y;
  logic [MB_POS_W-1:0] step_x;
  logic [MB_POS_W-1:0] step_y;
  logic [MB_POS_W-1:0] pos_x;
  logic [MB_POS_W-1:0] pos_y;

  // Staged macroblock and pipeline
  mb_ctrl_t staged_ctrl;
  logic staged;
  logic stage_pending;
  logic stage_free;
  logic [BE_STEPS-1:0] step_valid;
  mb_ctrl_t [BE_STEPS-1:0] step_ctrl;
  logic all_ready;
  logic any_valid;
  logic waiting;
  logic bubble_ok;
  logic pulse_next;
  logic pulse;
  logic bad_record;
  logic flush_cause;
  logic drop_early;
  logic flush;
  logic flush_timeout;
  logic [WATCHDOG_W-1:0] watchdog;
  logic watchdog_fire;

  // Broadcast register
  logic bc_valid;
  bc_kind_e bc_kind;
  logic [INDEX_W-1:0] bc_index;
  logic [SLICE_SLOT_W-1:0] bc_slot;
  beat_t bc_data;
  logic bc_last;
  logic bc_send;
  bc_kind_e bc_send_kind;
  logic [SLICE_SLOT_W-1:0] bc_send_slot;
  beat_t bc_send_data;
  logic bc_send_last;
  logic [INDEX_W-1:0] bc_send_index;

  // Picture record and context reset
  pic_rec_t pic;
  logic pic_start;
  logic [NUM_CTX-1:0][31:0] rd_ptr;
  logic [NUM_CTX-1:0][31:0] follow_ptr;
  logic fence_hit;
  logic be_done;

  // Picture queue
  localparam int unsigned QUEUE_DEPTH = 2;
  logic [QUEUE_DEPTH-1:0] queue_valid;
  picq_entry_t [QUEUE_DEPTH-1:0] queue_entry;
  logic [QUEUE_DEPTH-1:0] queue_published;
  logic queue_holds_fenced;
  picq_entry_t head_entry;
  logic head_fenced;
  logic be_busy;
  logic picq_take;

  assign head_kind = rec_kind_e'(head_data[7:0]);
  assign head_words = head_data[15:8];
  assign head_mb = mb_rec_t'(head_data);
  assign head_slice_qp = head_data[SLICE_QP_LSB+:QP_W];
  assign head_conceal = conceal_rec_t'(head_data);
  assign head_pic = pic_rec_t'(head_data);

  // Queue pictures from the front end
  assign be_busy = (state != ST_IDLE);

  ntv_bectl_picq u_picq (
      .clk(clk),
      .rst_n(rst_n),
      .picq(picq),
      .be_busy(be_busy),
      .entry_valid(queue_valid),
      .entry(queue_entry),
      .take(picq_take),
      .drop(ctxrst.req),
      .drop_ctx(ctxrst.ctx),
      .holds_drop_ctx(queue_holds_fenced)
  );

  assign head_entry = queue_entry[0];

  // Ring of the head entry
  assign ring_base  = ctxtab.entry[head_entry.ctx].ibuf_base + addr_t'(IBUF_RING_OFFSET);
  assign ring_bytes = ctxtab.entry[head_entry.ctx].ibuf_bytes - IBUF_RING_OFFSET;

  ntv_bectl_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(fetch_start),
      .run(fetch_run),
      .start_ctx(head_entry.ctx),
      .start_job(head_entry.job),
      .start_offset(head_entry.ring_offset),
      .start_base(ring_base),
      .start_ring_bytes(ring_bytes),
      .wr_ptr(ring.wr_ptr[cur_ctx]),
      .idle(fetch_idle),
      .error(fetch_error),
      .head_valid(head_valid),
      .head_data(head_data),
      .head_next_offset(head_next_offset),
      .head_pop(head_pop),
      .rec_rd(rec_rd)
  );

  // Context reset fence
  assign fence_hit = ctxrst.req && (cur_ctx == ctxrst.ctx) && (state != ST_IDLE);
  assign head_fenced = ctxrst.req && (head_entry.ctx == ctxrst.ctx);
  assign be_done = ctxrst.req && !fence_hit && !queue_holds_fenced;
  assign ctxrst.be_done = be_done;

  // Check that each queued first word lies in the published span [rd_ptr, wr_ptr]
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic [31:0] read;
      logic [31:0] write;
      logic [31:0] offset;
      read = rd_ptr[queue_entry[i].ctx];
      write = ring.wr_ptr[queue_entry[i].ctx];
      offset = queue_entry[i].ring_offset;
      queue_published[i] = (read <= write) ? ((offset >= read) && (offset <= write)) :
          ((offset >= read) || (offset <= write));
    end
  end

  // Take the head once the reader has drained and its picture record is published
  assign picq_take = (state == ST_IDLE) && fetch_idle && queue_valid[0] && queue_published[0]
      && !head_fenced;
  assign fetch_start = picq_take;
  assign fetch_run = (state == ST_PIC) || (state == ST_RECORD) || (state == ST_SLICE)
      || (state == ST_MB_WORDS) || (state == ST_CONCEAL);

  // Next slice slot is free once no step and no staged macroblock names it
  assign new_slot = cur_slot + 1'b1;
  always_comb begin
    slot_busy = staged && (staged_ctrl.slice_slot == new_slot);
    for (int s = 0; s < BE_STEPS; s++) begin
      if (step_valid[s] && (step_ctrl[s].slice_slot == new_slot)) begin
        slot_busy = 1'b1;
      end
    end
  end

  // Step the macroblock position in scan order (pairs when MBAFF)
  always_comb begin
    step_x = pos_x;
    step_y = pos_y;
    if (pic.mbaff && !pos_y[0]) begin
      step_y = pos_y + 1'b1;
    end else begin
      if (pic.mbaff) begin
        step_y = pos_y - 1'b1;
      end
      if (MB_COLS_W'(pos_x) + 1'b1 >= pic.width_mbs) begin
        step_x = '0;
        step_y = pos_y + 1'b1;
      end else begin
        step_x = pos_x + 1'b1;
      end
    end
  end

  assign pos_x = (state == ST_CONCEAL) ? next_x : head_mb.mb_x;
  assign pos_y = (state == ST_CONCEAL) ? next_y : head_mb.mb_y;

  // Decide the pulse when every stage is ready and the next macroblock is staged, or as a bubble
  assign all_ready = sync.mvp_ready && sync.inter_ready && sync.itq_ready && sync.intra_ready
      && sync.dbf_ready;
  assign any_valid = |step_valid;
  assign waiting = ((state == ST_RECORD) && (!head_valid || ((head_kind == REC_SLICE) && slot_busy)))
      || ((state == ST_SLICE) && !head_valid) || (state == ST_DRAIN);
  assign bubble_ok = !staged && !stage_pending && any_valid && waiting;

  // Stage the next macroblock from the pulse cycle on. Its words reach the stages a cycle later,
  // after the pulse, and the step registers take the old control on the same edge.
  assign stage_free = (!staged || pulse) && !stage_pending;
  assign pulse_next = rst_n && all_ready && (staged || bubble_ok) && !flush
      && ((state == ST_RECORD) || (state == ST_SLICE) || (state == ST_MB_WORDS)
          || (state == ST_CONCEAL) || (state == ST_DRAIN));

  // Register the pulse once per stage. The readies of a pulse cycle are stale, because the
  // stages lower them on its edge, so no copy rises again after a pulse. Each copy is gated with
  // its own output, which also keeps synthesis from merging the copies into one flop.
  logic pulse_mvp;
  logic pulse_inter;
  logic pulse_itq;
  logic pulse_intra;
  logic pulse_dbf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse <= 1'b0;
      pulse_mvp <= 1'b0;
      pulse_inter <= 1'b0;
      pulse_itq <= 1'b0;
      pulse_intra <= 1'b0;
      pulse_dbf <= 1'b0;
    end else begin
      pulse <= pulse_next && !pulse;
      pulse_mvp <= pulse_next && !pulse_mvp;
      pulse_inter <= pulse_next && !pulse_inter;
      pulse_itq <= pulse_next && !pulse_itq;
      pulse_intra <= pulse_next && !pulse_intra;
      pulse_dbf <= pulse_next && !pulse_dbf;
    end
  end

  // Abandon the picture on the watchdog, an abort record, a record read error or a fence
  assign watchdog_fire = (watchdog == WATCHDOG_W'(BE_WATCHDOG_CYCLES - 1));
  assign bad_record = (state == ST_RECORD) && head_valid && (head_kind != REC_MB)
      && (head_kind != REC_SLICE) && (head_kind != REC_CONCEAL) && (head_kind != REC_END);
  assign flush_cause = (state != ST_IDLE) && (state != ST_START)
      && !(flushed && (state == ST_DONE_WAIT))
      && (watchdog_fire || fence_hit || fetch_error || bad_record);

  // Leave a picture whose record has not reached the stages without a flush, because no stage
  // holds anything of it and ntv_dbf reports no picture for it.
  assign drop_early = flush_cause && (state == ST_PIC);

  // Hold a flush out of the pulse cycle, so no stage sees both. Every cause but the watchdog
  // stays until the flush, and the pulse restarts the watchdog.
  assign flush = flush_cause && (state != ST_PIC) && !pulse;

  // Mark a picture the back end gave up on by itself. A fence or a record read error resets the
  // context through ntv_host instead, so those end the job BUS_ERROR or ABORTED.
  assign flush_timeout = flush && !fence_hit && !fetch_error;

  // Describe one macroblock in each conceal word
  always_comb begin
    conceal_word = conceal_rec;
    conceal_word.first_mb = next_addr;
    conceal_word.count = 16'd1;
  end

  // Pop the head word and choose what to broadcast
  always_comb begin
    head_pop = 1'b0;
    bc_send = 1'b0;
    bc_send_kind = BC_MB_HEADER;
    bc_send_slot = cur_slot;
    bc_send_data = head_data;
    bc_send_last = 1'b0;
    bc_send_index = '0;
    if (!flush && !drop_early && head_valid) begin
      unique case (state)
        ST_PIC: begin
          head_pop = (head_kind == REC_PIC);
          bc_send = (head_kind == REC_PIC);
          bc_send_kind = BC_PIC;
          bc_send_last = 1'b1;
        end
        ST_RECORD: begin
          if (head_kind == REC_SLICE && !slot_busy) begin
            head_pop = 1'b1;
            bc_send = 1'b1;
            bc_send_kind = BC_SLICE;
            bc_send_slot = new_slot;
            bc_send_last = (head_words <= 8'd1);
          end else if (head_kind == REC_MB && stage_free) begin
            head_pop = 1'b1;
            bc_send = 1'b1;
            bc_send_kind = BC_MB_HEADER;
            bc_send_last = (head_words <= 8'd1);
          end else if (head_kind == REC_CONCEAL && stage_free) begin
            head_pop = 1'b1;
          end else if (head_kind == REC_END) begin
            head_pop = 1'b1;
          end
        end
        ST_SLICE: begin
          head_pop = 1'b1;
          bc_send = 1'b1;
          bc_send_kind = BC_SLICE;
          bc_send_index = word_index;
          bc_send_last = (word_index + 1'b1 == record_words);
        end
        ST_MB_WORDS: begin
          head_pop = 1'b1;
          bc_send = 1'b1;
          bc_send_index = word_index;
          bc_send_last = (word_index + 1'b1 == record_words);
          if (record_class == MB_INTER && word_index <= INDEX_W'(MB_MVD_WORDS)) begin
            bc_send_kind = BC_MB_MVD;
          end else if (record_class == MB_IPCM) begin
            bc_send_kind = BC_MB_PCM;
          end else begin
            bc_send_kind = BC_MB_COEF;
          end
        end
        default: begin
        end
      endcase
    end

    // Send one conceal word per macroblock of the run
    if (!flush && (state == ST_CONCEAL) && stage_free) begin
      bc_send = 1'b1;
      bc_send_kind = BC_CONCEAL;
      bc_send_last = 1'b1;
      bc_send_data = beat_t'(conceal_word);
    end
  end

  // Parser state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      cur_ctx <= '0;
      word_index <= '0;
      record_words <= '0;
      record_class <= MB_I4X4;
      cur_slot <= '1;
      last_qp <= '0;
      conceal_rec <= '0;
      conceal_left <= '0;
      flushed <= 1'b0;
    end else if (flush) begin
      state   <= ST_DONE_WAIT;
      flushed <= 1'b1;
    end else if (drop_early) begin
      state <= ST_START;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (fetch_start) begin
            state   <= ST_PIC;
            cur_ctx <= head_entry.ctx;
            flushed <= 1'b0;
          end
        end
        ST_PIC: begin
          if (head_valid) begin
            state   <= (head_kind == REC_PIC) ? ST_RECORD : ST_START;
            last_qp <= '0;
          end
        end
        ST_RECORD: begin
          if (head_pop) begin
            word_index   <= INDEX_W'(1);
            record_words <= INDEX_W'(head_words);
            unique case (head_kind)
              REC_SLICE: begin
                cur_slot <= new_slot;
                last_qp  <= head_slice_qp;
                if (head_words > 8'd1) begin
                  state <= ST_SLICE;
                end
              end
              REC_MB: begin
                record_class <= head_mb.mb_class;
                last_qp <= head_mb.qp;
                if (head_words > 8'd1) begin
                  state <= ST_MB_WORDS;
                end
              end
              REC_CONCEAL: begin
                conceal_rec  <= head_conceal;
                conceal_left <= head_conceal.count;
                if (head_conceal.count != '0) begin
                  state <= ST_CONCEAL;
                end
              end
              REC_END: begin
                state <= ST_DRAIN;
              end
              default: begin
              end
            endcase
          end
        end
        ST_SLICE, ST_MB_WORDS: begin
          if (head_pop) begin
            word_index <= word_index + 1'b1;
            if (word_index + 1'b1 == record_words) begin
              state <= ST_RECORD;
            end
          end
        end
        ST_CONCEAL: begin
          if (bc_send) begin
            conceal_left <= conceal_left - 1'b1;
            if (conceal_left == 16'd1) begin
              state <= ST_RECORD;
            end
          end
        end
        ST_DRAIN: begin
          if (!any_valid && !staged && !stage_pending) begin
            state <= ST_DONE_WAIT;
          end
        end
        // Wait for the report of a flushed picture as well, however long it takes, because
        // ntv_dbf sends it only once every write it issued has its response. A burst that the
        // write port holds would otherwise go out after the fence under the next picture.
        ST_DONE_WAIT: begin
          if (picdone.valid || !report_due) begin
            state <= ST_START;
          end
        end
        // Leave the picture only once ntv_mvp is ready and neither ntv_mvp nor ntv_refc has a
        // read waiting. After a flush ntv_mvp may still be finishing a motion store burst whose
        // address, context and job come from the picture record, an early co-located read of a
        // slice that ends the picture may still wait, ntv_refc may still offer a block read, and
        // ntv_mem counts each against its context only once it takes it.
        ST_START: begin
          if (fetch_idle && sync.mvp_ready && !sync.mvp_read_pending
              && !sync.refc_read_pending) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Track the next macroblock position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_addr <= '0;
      next_x <= '0;
      next_y <= '0;
    end else if (pic_start) begin
      next_addr <= '0;
      next_x <= '0;
      next_y <= '0;
    end else if ((state == ST_RECORD && head_pop && head_kind == REC_MB)
                 || (state == ST_CONCEAL && bc_send && !flush)) begin
      next_addr <= ((state == ST_CONCEAL) ? next_addr : head_mb.mb_addr) + 1'b1;
      next_x <= step_x;
      next_y <= step_y;
    end
  end

  // Stage the control of the next macroblock one cycle after its last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
      stage_pending <= 1'b0;
      staged_ctrl <= '0;
    end else if (flush) begin
      staged <= 1'b0;
      stage_pending <= 1'b0;
    end else begin
      if (pulse) begin
        staged <= 1'b0;
      end
      if (stage_pending) begin
        staged <= 1'b1;
        stage_pending <= 1'b0;
      end
      if (state == ST_RECORD && head_pop && head_kind == REC_MB) begin
        staged_ctrl <= '0;
        staged_ctrl.rec <= head_mb;
        staged_ctrl.slice_slot <= cur_slot;
        staged_ctrl.conceal <= CONCEAL_NONE;
        staged_ctrl.last_in_pic <= (head_mb.mb_addr == last_mb_addr);
        if (head_words <= 8'd1) begin
          stage_pending <= 1'b1;
        end
      end
      if (state == ST_MB_WORDS && head_pop && (word_index + 1'b1 == record_words)) begin
        stage_pending <= 1'b1;
      end
      if (state == ST_CONCEAL && bc_send) begin
        staged_ctrl <= '0;
        staged_ctrl.rec.kind <= REC_MB;
        staged_ctrl.rec.words <= 8'd1;
        staged_ctrl.rec.mb_addr <= next_addr;
        staged_ctrl.rec.mb_x <= next_x;
        staged_ctrl.rec.mb_y <= next_y;
        staged_ctrl.rec.qp <= last_qp;
        staged_ctrl.rec.emap <= EMAP_CONCEALED;
        staged_ctrl.slice_slot <= cur_slot;
        staged_ctrl.last_in_pic <= (next_addr == last_mb_addr);
        if (conceal_rec.mode == CONCEAL_TEMPORAL) begin
          staged_ctrl.rec.mb_class <= MB_P_SKIP;
          staged_ctrl.rec.part_pred[0] <= PRED_L0;
          staged_ctrl.conceal <= CONCEAL_TEMPORAL;
        end else begin
          staged_ctrl.rec.mb_class <= MB_I16X16;
          staged_ctrl.rec.intra16_mode <= 2'd2;
          staged_ctrl.conceal <= CONCEAL_SPATIAL;
        end
        stage_pending <= 1'b1;
      end
    end
  end

  // Shift the pipeline on the pulse
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      step_valid <= '0;
    end else if (pulse) begin
      step_valid <= {step_valid[BE_STEPS-2:0], staged};
    end
  end

  always_ff @(posedge clk) begin
    if (pulse) begin
      step_ctrl <= {step_ctrl[BE_STEPS-2:0], staged_ctrl};
    end
  end

  // Picture record and size
  mb_addr_t pic_mbs;
  logic [MB_POS_W-1:0] pic_rows;

  assign pic_rows = (head_pic.structure == FIELD_FRAME) ? head_pic.height_mbs : head_pic.height_mbs >> 1;
  assign pic_mbs = MB_ADDR_W'(head_pic.width_mbs * pic_rows);

  assign pic_start = (state == ST_PIC) && head_valid && (head_kind == REC_PIC) && !drop_early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic <= '0;
      last_mb_addr <= '0;
    end else begin
      if (pic_start) begin
        pic <= head_pic;
        last_mb_addr <= pic_mbs - 1'b1;
      end
    end
  end

  // Register the broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bc_valid <= 1'b0;
      bc_kind  <= BC_PIC;
      bc_index <= '0;
      bc_slot  <= '0;
      bc_data  <= '0;
      bc_last  <= 1'b0;
    end else begin
      bc_valid <= bc_send;
      if (bc_send) begin
        bc_kind  <= bc_send_kind;
        bc_index <= bc_send_index;
        bc_slot  <= bc_send_slot;
        bc_data  <= bc_send_data;
        bc_last  <= bc_send_last;
      end
    end
  end

  // Delay pic_start to line up with its broadcast word
  logic pic_start_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_start_q <= 1'b0;
    end else begin
      pic_start_q <= pic_start;
    end
  end

  // Expect one report for every picture started, also when it comes before the last step empties
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_due <= 1'b0;
    end else if (pic_start) begin
      report_due <= 1'b1;
    end else if (picdone.valid) begin
      report_due <= 1'b0;
    end
  end

  // Watchdog counts only while a stage holds a macroblock and is not done, and never while the
  // report of a flushed picture is awaited
  always_ff @(posedge clk) begin
    if (!rst_n || pulse || pic_start || flush || picdone.valid || (state == ST_IDLE) || flushed) begin
      watchdog <= '0;
    end else if ((any_valid && !all_ready) || (state == ST_DONE_WAIT)) begin
      watchdog <= watchdog + 1'b1;
    end
  end

  // Choose where an idle context's read pointer may go. Every published word of a context ahead
  // of its oldest queued picture record belongs to a picture that has ended, because an entry is
  // pushed with the first word of its picture. Following the write pointer up to that record frees
  // the ring behind a flushed picture, and stopping there keeps the queued picture's words.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      follow_ptr[c] = ring.wr_ptr[c];
      for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
        if (queue_valid[i] && (queue_entry[i].ctx == CTX_W'(c))) begin
          follow_ptr[c] = queue_published[i] ? queue_entry[i].ring_offset : ring.wr_ptr[c];
        end
      end
    end
  end

  // Read pointers move as words are consumed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!be_busy || (cur_ctx != CTX_W'(c))) begin
          rd_ptr[c] <= follow_ptr[c];
        end
      end
      if (head_valid && head_pop) begin
        rd_ptr[cur_ctx] <= head_next_offset;
      end
      if (be_done) begin
        rd_ptr[ctxrst.ctx] <= '0;
      end
    end
  end

  assign ring.rd_ptr = rd_ptr;

  // Outputs
  assign sync.pic_start = pic_start_q;
  assign sync.pic = pic;
  assign sync.mvp_pulse = pulse_mvp;
  assign sync.inter_pulse = pulse_inter;
  assign sync.itq_pulse = pulse_itq;
  assign sync.intra_pulse = pulse_intra;
  assign sync.dbf_pulse = pulse_dbf;
  assign sync.step_valid = step_valid;
  assign sync.step_ctrl = step_ctrl;
  assign sync.flush = flush;
  assign sync.flush_timeout = flush_timeout;
  assign recbc.valid = bc_valid;
  assign recbc.kind = bc_kind;
  assign recbc.index = bc_index;
  assign recbc.slice_slot = bc_slot;
  assign recbc.data = bc_data;
  assign recbc.last = bc_last;

endmodule
