// ntv_bectl testbench
module tb_bectl;
  import ntv_pkg::*;

  import "DPI-C" function int tb_build(
    input int seed,
    input int pictures,
    input int start_offset,
    input int bytes,
    input int ring_mask
  );
  import "DPI-C" function int tb_pic_start(input int i);
  import "DPI-C" function int tb_pic_end(input int i);
  import "DPI-C" function int tb_pic_ring(input int i);
  import "DPI-C" function int tb_pic_words(input int i);
  import "DPI-C" function int tb_ring_wraps(input int r);
  import "DPI-C" function void tb_ring_word(
    input int r,
    input int offset,
    output bit [255:0] data
  );
  import "DPI-C" function int tb_check_bc(
    input int kind,
    input int index,
    input int slot,
    input bit [255:0] data,
    input int last
  );
  import "DPI-C" function int tb_check_ctrl(
    input bit [255:0] rec,
    input int slot,
    input int conceal,
    input int last
  );
  import "DPI-C" function void tb_flush(input int pic);
  import "DPI-C" function int tb_remaining();
  import "DPI-C" function void tb_drop(input int pic);
  import "DPI-C" function void tb_issue_word(input int r);
  import "DPI-C" function void tb_skip_picture(input int pic);
  import "DPI-C" function void tb_set_mbaff(input int on);

  localparam int RINGS = 2;
  localparam int MAX_PICTURES = 16;
  localparam int MAX_CYCLES = 600000;
  localparam addr_t IBUF_BASE[RINGS] = '{40'h12_3450_0000, 40'h12_3480_0000};
  localparam ctx_t RING_CTX[RINGS] = '{ctx_t'(3), ctx_t'(5)};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  ntv_picq_if picq ();
  ntv_ring_if ring ();
  ntv_mem_rd_if rec_rd ();
  ntv_ctxtab_if ctxtab ();
  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_picdone_if picdone ();
  ntv_ctxrst_if ctxrst ();

  ntv_bectl dut (
      .clk(clk),
      .rst_n(rst_n),
      .picq(picq),
      .ring(ring),
      .rec_rd(rec_rd),
      .ctxtab(ctxtab),
      .sync(sync),
      .recbc(recbc),
      .picdone(picdone),
      .ctxrst(ctxrst)
  );

  // Case settings
  int case_id;
  int seed;
  int pictures;
  int ring_bytes;
  int ring_mask = 0;
  int errors = 0;
  int cycle = 0;
  int stall_step = -1;  // step that never finishes one macroblock
  int stall_pic = -1;
  int fe_pause = 0;  // cycles the front end stops mid-picture
  int fe_rate = 4;  // the front end issues a word on three of this many cycles
  int publish_lag = 8;  // most cycles from issue to write response
  int stage_cycles = 60;  // most cycles a stand-in stage spends on a macroblock
  int mvp_hold = 0;  // cycles the stand-in ntv_mvp keeps its ready low after a flush
  int refc_hold = 0;  // cycles the stand-in ntv_refc keeps a read of the flushed picture after a flush
  int mvp_tail = 0;  // cycles the stand-in ntv_mvp keeps a co-located read pending after a picture
  int report_hold = 0;  // cycles the stand-in ntv_dbf takes to report a flushed picture
  int hold_pic = -1;  // picture whose end record waits until after a flush
  int flush_cycle = 0;
  bit fast = 0;  // stand-in stages finish at once
  int flushes = 0;
  int want_flushes = 0;
  int want_full = 0;  // cycles with two pictures held and a push refused that the case needs
  int full_cycles = 0;
  int pulses = 0;
  int mbs = 0;
  int pic_starts = 0;
  int pics_done = 0;
  int start_cycle = 0;
  int error_pic = -1;  // picture whose first record read is answered with an error response
  int unpublished_pic = -1;  // picture whose first record stays unpublished until a fence
  int fence_limit = 0;  // most cycles a fence may take, when set
  bit report_now = 0;  // the stand-in ntv_dbf finishes at once and reports without delay
  int fence_cycles = 0;

  function automatic int ring_of(ctx_t ctx);
    return (ctx == RING_CTX[1]) ? 1 : 0;
  endfunction

  // Context table
  always_comb begin
    ctxtab.entry = '0;
    for (int r = 0; r < RINGS; r++) begin
      ctxtab.entry[RING_CTX[r]].open = 1'b1;
      ctxtab.entry[RING_CTX[r]].ibuf_base = IBUF_BASE[r];
      ctxtab.entry[RING_CTX[r]].ibuf_bytes = IBUF_RING_OFFSET + 32'(ring_bytes);
    end
    ctxtab.cpl_base = '0;
    ctxtab.cpl_bytes = '0;
    ctxrst.req = fence;
    ctxrst.ctx = RING_CTX[0];
  end

  // Pictures the back end has taken, in order, and those it has finished or that were dropped
  int queued[$];
  int be_pic = -1;
  bit be_started = 0;
  bit finished[MAX_PICTURES];
  int dropped = 0;

  // Pulse copies: the checks follow the dbf copy, and each stand-in stage its own
  logic pulse;
  logic [BE_STEPS-1:0] stage_pulse;

  assign pulse = sync.dbf_pulse;
  assign stage_pulse = {sync.dbf_pulse, sync.intra_pulse, sync.inter_pulse, sync.itq_pulse, 1'b0,
                        sync.mvp_pulse, 1'b0};

  // Error response to the first record read of a picture, and the wait for an unpublished record
  bit error_given = 0;
  bit error_seen = 0;
  int waited_first = 0;

  // Context reset fence of the first ring
  bit fence = 0;
  bit fence_used = 0;
  int fence_case = 0;
  int pic_pulses = 0;
  always_ff @(posedge clk) begin
    if (sync.pic_start) pic_pulses <= 0;
    else if (pulse) pic_pulses <= pic_pulses + 1;
  end

  // Start the fence in the second picture, or with a picture of the ring in the back end, the
  // next one queued and a picture of the other ring refused
  logic fence_start;
  always_comb begin
    fence_start = 1'b0;
    if (rst_n && !fence && !fence_used) begin
      if (fence_case == 1) begin
        fence_start = (pic_starts == 2) && (pic_pulses >= 3);
      end else if (fence_case == 2) begin
        fence_start = dut.be_busy && (dut.cur_ctx == RING_CTX[0]) && !dut.flushed
            && dut.queue_valid[0] && (dut.queue_entry[0].ctx == RING_CTX[0])
            && picq.valid && !picq.ready && (picq.entry.ctx == RING_CTX[1]);
      end else if (fence_case == 3) begin
        fence_start = dut.be_busy && (dut.cur_ctx == RING_CTX[1]) && dut.queue_valid[0]
            && (dut.queue_entry[0].ctx == RING_CTX[0]);
      end else if (fence_case == 4) begin
        // As ntv_host does in the cycle after an error response of the context
        fence_start = error_seen;
      end else if (fence_case == 6) begin
        // After the report of a picture of the context, while the last steps still drain
        fence_start = be_started && reported && (be_pic >= 0) && (tb_pic_ring(be_pic) == 0)
            && (dut.state == dut.ST_DRAIN);
      end else if (fence_case == 7) begin
        // After the report of a picture of the context, while ntv_mvp still has a read pending
        fence_start = be_started && reported && (be_pic >= 0) && (tb_pic_ring(be_pic) == 0)
            && (dut.state == dut.ST_START) && (mvp_tail_left != 0);
      end else if (fence_case == 5) begin
        // As ntv_host does after a ring write error, while the back end waits for the record
        fence_start = (be_pic == unpublished_pic) && (dut.state == dut.ST_PIC) && (waited_first > 40);
      end
    end
  end

  // Front end: issue ring words in picture order, push each entry with its picture record, and
  // publish words in order a few cycles later
  typedef struct {
    int ring;
    int after;
    int due;
    int pic;
    bit last;
  } issued_t;
  issued_t issued[$];
  int fe_pic = 0;
  bit fe_pushed = 0;
  int fe_left = 0;  // words of the front end's picture still to issue
  int fe_pos[RINGS];
  int pause_left = 0;
  bit pause_done = 0;
  logic [RINGS-1:0][31:0] wr_ptr;

  function automatic int ring_free(int r, int pos);
    int read = int'(ring.rd_ptr[RING_CTX[r]]);
    return (read > pos) ? read - pos : ring_bytes - pos + read;
  endfunction

  function automatic bit fe_skip(int p);
    return (fence || fence_used) && (tb_pic_ring(p) == 0);
  endfunction

  // Offer the next entry from registers, so the model's blocking updates never race the design
  logic offer_valid;
  picq_entry_t offer_entry;

  always_comb begin
    ring.wr_ptr = '0;
    for (int r = 0; r < RINGS; r++) ring.wr_ptr[RING_CTX[r]] = wr_ptr[r];
    picq.valid = offer_valid;
    picq.entry = offer_entry;
  end

  // Issue one word of the front end's picture
  function automatic void fe_issue();
    int r = tb_pic_ring(fe_pic);
    issued_t w;
    tb_issue_word(r);
    fe_pos[r] = (fe_pos[r] + 32 >= ring_bytes) ? fe_pos[r] + 32 - ring_bytes : fe_pos[r] + 32;
    w.ring = r;
    w.after = fe_pos[r];
    w.due = cycle + 1 + int'($urandom % publish_lag);
    w.pic = fe_pic;
    w.last = (fe_left == 1);
    if (issued.size() > 0 && issued[$].due > w.due) w.due = issued[$].due;
    issued.push_back(w);
    fe_left--;
    if (fe_left == 0) begin
      fe_pic++;
      fe_pushed = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        fe_pos[r] = tb_pic_start(0);
        wr_ptr[r] <= 32'(tb_pic_start(0));
      end
      pause_left = fe_pause;
    end else begin
      // Check the wait rule: at most one earlier picture is unfinished at a push
      if (picq.valid && picq.ready) begin
        int open_pics;
        open_pics = 0;
        for (int p = 0; p < fe_pic; p++) begin
          if (!finished[p]) open_pics++;
        end
        if (open_pics > 1) begin
          $display("bectl: picture %0d pushed with %0d earlier pictures unfinished", fe_pic,
                   open_pics);
          errors++;
        end
        if ($test$plusargs("trace")) $display("bectl: push %0d at %0d, queue %b, busy %0d", fe_pic, cycle, dut.queue_valid, dut.be_busy);
        queued.push_back(fe_pic);
        fe_pushed = 1;
        fe_left = tb_pic_words(fe_pic);
        fe_issue();
      end else if (fe_pic < pictures && fe_skip(fe_pic)) begin
        tb_drop(fe_pic);
        tb_skip_picture(fe_pic);
        finished[fe_pic] = 1;
        dropped++;
        fe_pos[tb_pic_ring(fe_pic)] = tb_pic_end(fe_pic);
        fe_pic++;
        fe_pushed = 0;
      end else if (fe_pause != 0 && !pause_done && pulses > 5) begin
        if (pause_left == 0) pause_done = 1;
        else pause_left--;
      end else if (fe_pic < pictures && fe_pushed && (($urandom % fe_rate) < 3)
                   && ring_free(tb_pic_ring(fe_pic), fe_pos[tb_pic_ring(fe_pic)]) > 32) begin
        fe_issue();
      end

      // Publish words in order; hold the end record of one picture until after its flush, and
      // the first record of another until a fence drops it
      if (issued.size() > 0 && issued[0].due <= cycle) begin
        if (issued[0].pic == hold_pic && issued[0].last
            && (flushes == 0 || cycle < flush_cycle + 1000)) begin
        end else if (issued[0].pic == unpublished_pic) begin
        end else begin
          wr_ptr[issued[0].ring] <= 32'(issued[0].after);
          void'(issued.pop_front());
        end
      end

      // Follow the picture queue
      if (dut.picq_take && $test$plusargs("trace")) $display("bectl: take %0d at %0d", queued[0], cycle);
      if (dut.picq_take) begin
        be_pic = queued.pop_front();
        be_started = 0;
        waited_first = 0;
      end
      if (sync.pic_start) begin
        be_started = 1;
      end
      if (picdone.valid) begin
        finished[be_pic] = 1;
      end
      if (be_pic == unpublished_pic && dut.state == dut.ST_PIC) begin
        waited_first++;
      end

      // A picture that never reached the stages is dropped without a report
      if (rec_rd.rsp_valid && rec_rd.rsp_err && rec_rd.rsp_last) begin
        $display("bectl: error response to picture %0d at cycle %0d", be_pic, cycle);
        error_seen <= 1;
        if (!be_started && !finished[be_pic]) begin
          tb_drop(be_pic);
          finished[be_pic] = 1;
          dropped++;
        end
      end

      // Fence: drop the ring's queued entries and unpublished words, then clear its pointer
      if (fence_start) begin
        fence <= 1;
        fence_used <= 1;
        fence_cycles = 0;
        $display("bectl: fence at cycle %0d, state %0d", cycle, dut.state);
        if (be_pic >= 0 && tb_pic_ring(be_pic) == 0 && !be_started && !finished[be_pic]) begin
          tb_drop(be_pic);
          finished[be_pic] = 1;
          dropped++;
        end
        foreach (queued[i]) begin
          if (tb_pic_ring(queued[i]) == 0) begin
            tb_drop(queued[i]);
            finished[queued[i]] = 1;
            dropped++;
          end
        end
        queued = queued.find(q) with (tb_pic_ring(q) != 0);
        issued = issued.find(w) with (w.ring != 0);
        if (fe_pic < pictures && tb_pic_ring(fe_pic) == 0 && fe_pushed) begin
          tb_skip_picture(fe_pic);
          fe_pos[0] = tb_pic_end(fe_pic);
          fe_pic++;
          fe_pushed = 0;
        end
      end
      if (fence) begin
        fence_cycles++;
      end
      if (fence && ctxrst.be_done) begin
        if (fence_limit != 0 && fence_cycles > fence_limit) begin
          $display("bectl: fence took %0d cycles, at most %0d expected", fence_cycles, fence_limit);
          errors++;
        end
        if (dut.queue_valid != '0 && (dut.queue_entry[0].ctx == RING_CTX[0]
            || (dut.queue_valid[1] && dut.queue_entry[1].ctx == RING_CTX[0]))) begin
          $display("bectl: fence done with an entry of the context still queued");
          errors++;
        end
        fence <= 0;
        wr_ptr[0] <= '0;
      end

      // Count cycles in which two pictures are held and the front end waits
      if (picq.valid && !picq.ready && dut.be_busy && dut.queue_valid[0]) begin
        full_cycles++;
      end
    end

    // Offer the entry of the next picture once its record is due and has ring space
    offer_valid <= 1'b0;
    offer_entry <= '0;
    if (rst_n && (fe_pic < pictures) && !fe_pushed && !fe_skip(fe_pic) && !fence_start) begin
      offer_valid <= (fe_pos[tb_pic_ring(fe_pic)] == tb_pic_start(fe_pic))
          && (ring_free(tb_pic_ring(fe_pic), tb_pic_start(fe_pic)) > 32);
      offer_entry.ctx <= RING_CTX[tb_pic_ring(fe_pic)];
      offer_entry.job <= job_t'(fe_pic);
      offer_entry.ring_offset <= 32'(tb_pic_start(fe_pic));
    end
  end

  // Memory model with random latency and back-pressure, responses in order
  typedef struct {
    longint due;
    int ring;
    int offset;
    bit err;
  } rd_req_t;
  rd_req_t rd_queue[$];
  int beat = 0;
  logic [255:0] rsp_word;

  logic req_ready_random;
  always_ff @(posedge clk) req_ready_random <= (($urandom % 3) != 0);
  assign rec_rd.req_ready = rst_n && req_ready_random;

  // Distance of a ring offset from the read pointer
  function automatic int ring_dist(int r, int offset);
    int d = offset - int'(ring.rd_ptr[RING_CTX[r]]);
    if (d < 0) d += ring_bytes;
    return d;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && rec_rd.req_valid && rec_rd.req_ready) begin
      rd_req_t q;
      int r;
      int offset;
      int write;
      longint last_due;
      r = ring_of(rec_rd.req_ctx);
      offset = int'(rec_rd.req_addr - IBUF_BASE[r] - addr_t'(IBUF_RING_OFFSET));
      write = int'(wr_ptr[r]);
      if (offset < 0 || offset + 64 > ring_bytes || rec_rd.req_ctx != RING_CTX[r]) begin
        $display("bectl: read outside the ring at %h", rec_rd.req_addr);
        errors++;
      end
      if (ring_dist(r, offset) >= ring_dist(r, write) && ring_dist(r, offset + 32) >= ring_dist(
              r, write
          )) begin
        $display("bectl: read of offset %0d at or past the write pointer %0d", offset, write);
        errors++;
      end else if (tb_ring_wraps(r) == 0 && offset >= write) begin
        // Check against the write pointer alone when the ring does not wrap, so that a read
        // pointer that has run ahead of it cannot hide the read
        $display("bectl: read of offset %0d past the write pointer %0d", offset, write);
        errors++;
      end
      last_due = (rd_queue.size() > 0) ? rd_queue[$].due : 0;
      q.due = longint'(cycle) + 20 + longint'($urandom % 130);
      if (q.due <= last_due) q.due = last_due + 1;
      q.ring = r;
      q.offset = offset;
      q.err = (error_pic >= 0) && !error_given && (r == tb_pic_ring(error_pic))
          && (offset == tb_pic_start(error_pic) / 64 * 64);
      if (q.err) error_given <= 1'b1;
      rd_queue.push_back(q);
    end
  end

  always_comb begin
    rec_rd.rsp_valid = 1'b0;
    rec_rd.rsp_last = 1'b0;
    rec_rd.rsp_err = 1'b0;
    rec_rd.rsp_data = '0;
    rsp_word = '0;
    if (rst_n && rd_queue.size() > 0 && rd_queue[0].due <= longint'(cycle)) begin
      tb_ring_word(rd_queue[0].ring, rd_queue[0].offset + 32 * beat, rsp_word);
      rec_rd.rsp_valid = 1'b1;
      rec_rd.rsp_last  = (beat == 1);
      rec_rd.rsp_err   = rd_queue[0].err;
      rec_rd.rsp_data  = rd_queue[0].err ? '0 : rsp_word;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_rd.rsp_valid) begin
      if (beat == 1) begin
        void'(rd_queue.pop_front());
        beat <= 0;
      end else begin
        beat <= 1;
      end
    end
  end

  // Stand-in stages: each takes a random time per step
  int busy[BE_STEPS];
  logic [BE_STEPS-1:0] stage_ready;
  bit reported = 0;
  int done_delay = -1;

  assign sync.mvp_ready   = stage_ready[1];
  assign sync.itq_ready   = stage_ready[3];
  assign sync.inter_ready = stage_ready[4];
  assign sync.intra_ready = stage_ready[5];
  assign sync.dbf_ready   = stage_ready[6];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_ready <= '0;
      for (int s = 0; s < BE_STEPS; s++) busy[s] <= 0;
    end else begin
      for (int s = 1; s < BE_STEPS; s++) begin
        if (stage_pulse[s]) begin
          busy[s] <= (fast || (report_now && s == 6) || ($urandom % 3) == 0) ? 0
              : int'($urandom % stage_cycles);
          stage_ready[s] <= 1'b0;
        end else if (sync.flush) begin
          // ntv_mvp finishes a motion store burst that the flush left open, so its ready can stay
          // low for as long as the write port holds the burst's beats
          busy[s] <= (s == 1) ? mvp_hold : 0;
          stage_ready[s] <= (s != 1) || (mvp_hold == 0);
        end else if (stall_step == s && sync.step_valid[s] && pic_starts - 1 == stall_pic
                     && sync.step_ctrl[s].rec.mb_addr == 1) begin
          stage_ready[s] <= 1'b0;
        end else if (busy[s] > 0) begin
          busy[s] <= busy[s] - 1;
        end else begin
          stage_ready[s] <= 1'b1;
        end
      end
    end
  end

  // Stand-in dbf: report a started picture once, after its last macroblock or after a flush
  bit report_aborted = 0;
  bit report_timeout = 0;
  always_ff @(posedge clk) begin
    picdone.valid <= 1'b0;
    picdone.info  <= '0;
    if (!rst_n) begin
      reported <= 1;
    end else begin
      if (sync.pic_start) begin
        reported <= 0;
      end
      if (!(reported && !sync.pic_start) && done_delay < 0 && ((sync.step_valid[6]
          && sync.step_ctrl[6].last_in_pic && stage_ready[6]) || sync.flush)) begin
        done_delay <= report_now ? 0 : (sync.flush && report_hold != 0) ? report_hold
            : int'($urandom % 200);
        report_aborted <= sync.flush;
        report_timeout <= sync.flush && sync.flush_timeout;
      end else if (done_delay == 0) begin
        picdone.valid <= 1'b1;
        picdone.info.aborted <= report_aborted;
        picdone.info.timeout <= report_timeout;
        reported <= 1;
        done_delay <= -1;
        pics_done <= pics_done + 1;
      end else if (done_delay > 0) begin
        done_delay <= done_delay - 1;
      end
    end
  end

  // Check that neither the next picture nor the end of a fence comes while the stand-in ntv_mvp
  // still finishes a burst of the flushed picture
  bit mvp_finishing = 0;
  int held_starts = 0;
  int held_fences = 0;
  int mvp_errors = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (sync.flush && mvp_hold != 0) begin
        mvp_finishing <= 1;
      end else if (stage_ready[1]) begin
        mvp_finishing <= 0;
      end
      if (mvp_finishing && (dut.state == dut.ST_START) && dut.fetch_idle) begin
        held_starts <= held_starts + 1;
      end
      if (sync.pic_start && (mvp_finishing || !sync.mvp_ready)) begin
        $display("bectl: picture start at cycle %0d while ntv_mvp finishes a motion store burst",
                 cycle);
        mvp_errors <= mvp_errors + 1;
      end
      if (fence && ctxrst.be_done && mvp_finishing) begin
        $display("bectl: fence done at cycle %0d while ntv_mvp finishes a motion store burst",
                 cycle);
        mvp_errors <= mvp_errors + 1;
      end
      if (fence && mvp_finishing && !ctxrst.be_done) begin
        held_fences <= held_fences + 1;
      end
    end
  end

  // Stand-in ntv_refc: a reference read of the flushed picture waits for the read port. Neither
  // the next picture nor the end of a fence of its context may come before it is taken.
  int refc_left = 0;
  int refc_held_starts = 0;
  int refc_held_fences = 0;
  int refc_errors = 0;
  int refc_ctx = -1;
  bit refc_only = 0;

  assign sync.refc_read_pending = (refc_left != 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refc_left <= 0;
    end else begin
      if (sync.flush && refc_hold != 0) begin
        refc_left <= refc_hold;
        refc_ctx  <= int'(dut.cur_ctx);
      end else if (refc_left != 0) begin
        refc_left <= refc_left - 1;
      end
      // Count the cycles in which the back end stays in ST_START for ntv_refc alone
      refc_only <= (refc_left != 0) && (dut.state == dut.ST_START) && dut.fetch_idle
          && sync.mvp_ready;
      if (refc_only && (dut.state == dut.ST_START)) begin
        refc_held_starts <= refc_held_starts + 1;
      end
      if (sync.pic_start && refc_left != 0) begin
        $display(
            "bectl: picture start at cycle %0d while ntv_refc holds a read of the flushed picture",
            cycle);
        refc_errors <= refc_errors + 1;
      end
      if (fence && ctxrst.be_done && refc_left != 0 && refc_ctx == int'(ctxrst.ctx)) begin
        $display("bectl: fence done at cycle %0d while ntv_refc holds a read of the context",
                 cycle);
        refc_errors <= refc_errors + 1;
      end
      if (fence && refc_left != 0 && !ctxrst.be_done) begin
        refc_held_fences <= refc_held_fences + 1;
      end
    end
  end

  // Stand-in ntv_mvp: an early co-located read of a slice that ends the picture stays pending after
  // the picture's last macroblock. Neither the next picture nor the end of a fence of its context
  // may come before it is taken.
  int mvp_tail_left = 0;
  int mvp_tail_ctx = -1;
  int tail_starts = 0;
  int tail_fences = 0;
  int tail_errors = 0;

  assign sync.mvp_read_pending = (mvp_tail_left != 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mvp_tail_left <= 0;
    end else begin
      if (mvp_tail != 0 && !dut.flushed && (dut.state == dut.ST_DRAIN)) begin
        mvp_tail_left <= mvp_tail;
        mvp_tail_ctx  <= int'(dut.cur_ctx);
      end else if (mvp_tail_left != 0) begin
        mvp_tail_left <= mvp_tail_left - 1;
      end
      if ((mvp_tail_left != 0) && (dut.state == dut.ST_START) && dut.fetch_idle && sync.mvp_ready
          && !sync.refc_read_pending) begin
        tail_starts <= tail_starts + 1;
      end
      if (sync.pic_start && mvp_tail_left != 0) begin
        $display("bectl: picture start at cycle %0d while ntv_mvp has a co-located read pending",
                 cycle);
        tail_errors <= tail_errors + 1;
      end
      if (fence && ctxrst.be_done && mvp_tail_left != 0 && mvp_tail_ctx == int'(ctxrst.ctx)) begin
        $display("bectl: fence done at cycle %0d while ntv_mvp has a co-located read of the context",
                 cycle);
        tail_errors <= tail_errors + 1;
      end
      if (fence && mvp_tail_left != 0 && !ctxrst.be_done) begin
        tail_fences <= tail_fences + 1;
      end
    end
  end

  // Stand-in ntv_dbf writes of a flushed picture: the fence of its context may not end before
  // the report, because the report comes only once every write has its response
  int dbf_fence_errors = 0;
  int dbf_held_fences = 0;
  always_ff @(posedge clk) begin
    if (rst_n && fence && be_pic >= 0 && tb_pic_ring(be_pic) == 0 && be_started && !reported) begin
      if (ctxrst.be_done) begin
        $display("bectl: fence done at cycle %0d before ntv_dbf reported a picture of the context",
                 cycle);
        dbf_fence_errors <= dbf_fence_errors + 1;
      end else begin
        dbf_held_fences <= dbf_held_fences + 1;
      end
    end
  end

  // Check every broadcast word and every control entering step 0
  bit check_step0 = 0;
  bit wait_done = 0;
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (recbc.valid) begin
        errors <= errors + tb_check_bc(
            int'(recbc.kind),
            int'(recbc.index),
            int'(recbc.slice_slot),
            recbc.data,
            int'(recbc.last)
        );
      end
      if (pulse) begin
        pulses <= pulses + 1;
        if (!(sync.mvp_ready && sync.inter_ready && sync.itq_ready && sync.intra_ready
              && sync.dbf_ready)) begin
          $display("bectl: pulse while a stage is busy");
          errors <= errors + 1;
        end
      end
      if ({sync.mvp_pulse, sync.inter_pulse, sync.itq_pulse, sync.intra_pulse} != {4{pulse}}) begin
        $display("bectl: pulse copies differ at cycle %0d", cycle);
        errors <= errors + 1;
      end
      check_step0 <= pulse;
      if ($test$plusargs("trace") && ((cycle % 2000 == 0)))
        $display("bectl: cycle %0d state %0d head %0d rd %0d/%0d wr %0d/%0d fe %0d issued %0d",
                 cycle, dut.state, dut.head_valid, ring.rd_ptr[RING_CTX[0]],
                 ring.rd_ptr[RING_CTX[1]], wr_ptr[0], wr_ptr[1], fe_pic, issued.size());
      if ($test$plusargs("trace") && pulse)
        $display("bectl: pulse at %0d, steps %b", cycle, sync.step_valid);
      if (check_step0 && sync.step_valid[0]) begin
        mbs <= mbs + 1;
        errors <= errors + tb_check_ctrl(
            sync.step_ctrl[0].rec,
            int'(sync.step_ctrl[0].slice_slot),
            int'(sync.step_ctrl[0].conceal),
            int'(sync.step_ctrl[0].last_in_pic)
        );
      end
      if (sync.pic_start) begin
        if (wait_done) begin
          $display("bectl: picture started before the previous one was done");
          errors <= errors + 1;
        end
        pic_starts <= pic_starts + 1;
        if ($test$plusargs("trace")) $display("bectl: picture start at %0d", cycle);
        wait_done <= 1;
      end
      if (picdone.valid) begin
        if ($test$plusargs("trace")) $display("bectl: picture done at %0d", cycle);
        wait_done <= 0;
      end
      if (sync.flush) begin
        $display("bectl: flush at cycle %0d, state %0d, steps %b, readies %b, timeout %0d", cycle,
                 dut.state, sync.step_valid, stage_ready, sync.flush_timeout);
        if (!be_started && !sync.pic_start) begin
          $display("bectl: flush of picture %0d, which never reached the stages", be_pic);
          errors <= errors + 1;
        end
        if (sync.flush_timeout != (stall_step >= 0)) begin
          $display("bectl: flush_timeout %0d for a flush caused by %s", sync.flush_timeout,
                   (stall_step >= 0) ? "the watchdog" : "a fence");
          errors <= errors + 1;
        end
        flushes <= flushes + 1;
        flush_cycle <= cycle;
        tb_flush(be_pic);
      end
      if (pulse && pulses == 0) begin
        start_cycle <= cycle;
      end
    end
  end

  // Run one case
  initial begin
    if (!$value$plusargs("case=%d", case_id)) case_id = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    pictures   = 4;
    ring_bytes = 32'h10000;
    case (case_id)
      1: begin
        stall_step = 4;
        stall_pic = 1;
        want_flushes = 1;
      end
      6: begin
        stall_step = 4;
        stall_pic = 1;
        want_flushes = 1;
        hold_pic = 1;
        fe_rate = 60;
      end
      5: begin
        fence_case = 1;
        want_flushes = 1;
        pictures = 5;
      end
      4: begin
        fast = 1;
        fe_rate = 3;
        pictures = 8;
      end
      2: begin
        fe_pause = 70000;
        fe_rate  = 40;
        pictures = 2;
      end
      7: begin
        // Slow back end, so the front end waits with two pictures held
        stage_cycles = 400;
        pictures = 8;
        ring_mask = 'b1001_0100;
        want_full = 1000;
      end
      8: begin
        // Fence with a picture of the context in the back end, its next picture queued and a
        // picture of another context refused
        fence_case = 2;
        stage_cycles = 200;
        want_flushes = 1;
        pictures = 7;
        ring_mask = 'b010_0100;
      end
      10: begin
        // Fence with a picture of another context in the back end and one of the context queued
        fence_case = 3;
        stage_cycles = 200;
        pictures = 6;
        ring_mask = 'b10_1001;
      end
      9: begin
        // Flushed picture whose end record is published late, followed by a queued picture of
        // another context, in a ring smaller than a picture
        stall_step = 4;
        stall_pic = 1;
        want_flushes = 1;
        hold_pic = 1;
        pictures = 6;
        ring_mask = 'b00_0100;
        ring_bytes = 4096;
        publish_lag = 200;
      end
      11: begin
        // Watchdog flush while ntv_mvp still holds a motion store burst for 600 cycles
        stall_step = 4;
        stall_pic = 1;
        want_flushes = 1;
        mvp_hold = 600;
      end
      12: begin
        // Context reset while ntv_mvp holds a motion store burst, with pictures of the other
        // context queued behind it
        fence_case = 1;
        want_flushes = 1;
        pictures = 6;
        ring_mask = 'b11_1100;
        mvp_hold = 600;
      end
      13: begin
        // MBAFF frames with conceal runs that start and end inside pairs
        tb_set_mbaff(1);
        pictures = 6;
      end
      14: begin
        // Error response to the picture record read of the first context's first picture, after
        // two pictures of the other context, then the fence of the first context
        fence_case = 4;
        error_pic = 2;
        pictures = 6;
        ring_mask = 'b10_1011;
        fence_limit = 2000;
      end
      15: begin
        // Fence of the first context while the back end waits for the picture record of its first
        // picture, after two pictures of the other context
        fence_case = 5;
        unpublished_pic = 2;
        pictures = 6;
        ring_mask = 'b10_1011;
        fence_limit = 2000;
      end
      17: begin
        // Watchdog flush while ntv_refc holds a reference read for 600 cycles
        stall_step = 4;
        stall_pic = 1;
        want_flushes = 1;
        refc_hold = 600;
      end
      18: begin
        // Context reset while ntv_refc holds a reference read of the context, with pictures of the
        // other context queued behind it
        fence_case = 1;
        want_flushes = 1;
        pictures = 6;
        ring_mask = 'b11_1100;
        refc_hold = 600;
      end
      19: begin
        // Watchdog flush while ntv_dbf holds the report for 70,000 cycles, as it does while the
        // write port holds a pixel burst of the flushed picture
        stall_step = 4;
        stall_pic = 1;
        want_flushes = 1;
        report_hold = 70000;
      end
      20: begin
        // Context reset while ntv_dbf holds the report for 70,000 cycles, with pictures of the
        // other context queued behind it
        fence_case = 1;
        want_flushes = 1;
        pictures = 6;
        ring_mask = 'b11_1100;
        report_hold = 70000;
      end
      21: begin
        // ntv_mvp keeps a co-located read pending for 300 cycles after every picture
        pictures = 6;
        ring_mask = 'b10_1010;
        mvp_tail = 300;
      end
      22: begin
        // Context reset after a picture's report while ntv_mvp still has a co-located read of it
        // pending, with pictures of the other context queued behind it
        fence_case = 7;
        pictures = 6;
        ring_mask = 'b11_1100;
        mvp_tail = 300;
      end
      16: begin
        // Fence of the first context after its picture was reported, while the steps still drain
        fence_case = 6;
        report_now = 1;
        stage_cycles = 300;
        want_flushes = 1;
        pictures = 6;
        ring_mask = 'b10_1011;
        fence_limit = 2000;
      end
      default: begin
      end
    endcase
    void'(tb_build(seed, pictures, (case_id == 3) ? ring_bytes - 1024 : 96, ring_bytes, ring_mask));
    if ($test$plusargs("trace")) begin
      for (int p = 0; p < pictures; p++)
        $display("bectl: picture %0d in ring %0d from %0d to %0d", p, tb_pic_ring(p), tb_pic_start(p),
                 tb_pic_end(p));
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < MAX_CYCLES && !(pics_done + dropped == pictures && !rec_rd.rsp_valid))
    @(posedge clk);
    repeat (20) @(posedge clk);
    if (fence_case != 0) begin
      $display("bectl: fence dropped %0d pictures", dropped);
      if (!fence_used) begin
        $display("bectl: the fence never started");
        errors++;
      end
    end
    if (pics_done + dropped != pictures) begin
      $display("bectl: only %0d of %0d pictures done in %0d cycles", pics_done, pictures, cycle);
      errors++;
    end
    if (want_flushes == 0 && tb_remaining() != 0) begin
      $display("bectl: %0d expected words or controls never seen", tb_remaining());
      errors++;
    end
    if (flushes != want_flushes) begin
      $display("bectl: %0d flushes, expected %0d", flushes, want_flushes);
      errors++;
    end
    errors += mvp_errors;
    errors += refc_errors;
    errors += tail_errors;
    errors += dbf_fence_errors;
    if (mvp_tail != 0) begin
      $display("bectl: %0d cycles waiting for a co-located read before the next picture, %0d in a fence",
               tail_starts, tail_fences);
      if (tail_starts == 0) begin
        $display("bectl: the back end never waited for a co-located read after a picture");
        errors++;
      end
    end
    if (report_hold != 0) begin
      $display("bectl: %0d cycles of a fence waiting for the report of a flushed picture",
               dbf_held_fences);
      if (fence_case != 0 && dbf_held_fences < report_hold / 2) begin
        $display("bectl: the fence did not wait for the report of the flushed picture");
        errors++;
      end
    end
    if (refc_hold != 0) begin
      $display("bectl: %0d cycles waiting for ntv_refc before the next picture, %0d in a fence",
               refc_held_starts, refc_held_fences);
      if (refc_held_starts == 0) begin
        $display("bectl: the back end never waited for ntv_refc after the flush");
        errors++;
      end
    end
    if (mvp_hold != 0) begin
      $display("bectl: %0d cycles waiting for ntv_mvp before the next picture, %0d in a fence",
               held_starts, held_fences);
      if (held_starts == 0) begin
        $display("bectl: the back end never waited for ntv_mvp after the flush");
        errors++;
      end
    end
    if (full_cycles < want_full) begin
      $display("bectl: two pictures held with a push refused for %0d cycles, expected %0d",
               full_cycles, want_full);
      errors++;
    end
    for (int r = 0; r < RINGS; r++) begin
      int last;
      last = -1;
      for (int p = 0; p < pictures; p++) if (tb_pic_ring(p) == r) last = p;
      if (last >= 0 && want_flushes == 0 && !(fence_used && r == 0)
          && ring.rd_ptr[RING_CTX[r]] != 32'(tb_pic_end(last))) begin
        $display("bectl: read pointer of ring %0d at %0d, expected %0d", r,
                 ring.rd_ptr[RING_CTX[r]], tb_pic_end(last));
        errors++;
      end
    end
    if (fast) begin
      $display(
          "bectl: %0d words per macroblock on average, %0d cycles per macroblock from first pulse",
          (tb_pic_end(pictures - 1) - tb_pic_start(0)) / 32 / mbs, (cycle - start_cycle) / mbs);
    end
    $display("bectl: case %0d seed %0d: %0d macroblocks, %0d pulses, %0d cycles, %0d cycles waiting with two pictures held, %s",
             case_id, seed, mbs, pulses, cycle, full_cycles, (errors == 0) ? "passed" : "FAILED");
    $finish;
  end

endmodule
