// ntv_bectl testbench
module tb_bectl;
  import ntv_pkg::*;

  import "DPI-C" function int tb_build(
    input int seed,
    input int pictures,
    input int start_offset
  );
  import "DPI-C" function int tb_ring_bytes();
  import "DPI-C" function int tb_pic_start(input int i);
  import "DPI-C" function int tb_pic_end(input int i);
  import "DPI-C" function void tb_ring_word(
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
  import "DPI-C" function void tb_flush();
  import "DPI-C" function int tb_remaining();
  import "DPI-C" function void tb_drop(input int pic);

  localparam int unsigned CTX = 3;
  localparam addr_t IBUF_BASE = 40'h12_3450_0000;
  localparam int unsigned MAX_CYCLES = 400000;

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
  int errors = 0;
  int cycle = 0;
  int stall_step = -1;  // step that never finishes one macroblock
  int stall_pic = -1;
  int fe_pause = 0;  // cycles the write pointer stops mid-picture
  int fe_rate = 4;
  int hold_pic = -1;  // picture whose end record waits until after a flush
  int flush_cycle = 0;
  bit fast = 0;  // stand-in stages finish at once  // the write pointer moves on three of this many cycles
  int flushes = 0;
  int want_flushes = 0;
  int pulses = 0;
  int mbs = 0;
  int pic_starts = 0;
  int pics_done = 0;
  int start_cycle = 0;
  int busy_cycles = 0;

  // Context table
  always_comb begin
    ctxtab.entry = '0;
    ctxtab.entry[CTX].open = 1'b1;
    ctxtab.entry[CTX].ibuf_base = IBUF_BASE;
    ctxtab.entry[CTX].ibuf_bytes = IBUF_RING_OFFSET + 32'(tb_ring_bytes());
    ctxtab.cpl_base = '0;
    ctxtab.cpl_bytes = '0;
    ctxrst.req = fence;
    ctxrst.ctx = ctx_t'(CTX);
  end

  // Context reset fence in the middle of the second picture
  bit fence = 0;
  int pic_pulses = 0;
  always_ff @(posedge clk) begin
    if (sync.pic_start) pic_pulses <= 0;
    else if (sync.pulse) pic_pulses <= pic_pulses + 1;
  end
  bit fence_used = 0;
  int fence_case = 0;
  int dropped = 0;
  always_ff @(posedge clk) begin
    if (rst_n && fence_case != 0) begin
      if (!fence && !fence_used && pic_starts == 2 && pic_pulses >= 3) begin
        fence <= 1;
        fence_used <= 1;
      end
      if (fence && ctxrst.be_done) begin
        fence <= 0;
      end
      if (fence && picq.valid && picq.ready) begin
        tb_drop(next_pic);
        dropped <= dropped + 1;
      end
    end
  end

  // Front end: picture queue and a write pointer that moves one word at a time
  int next_pic = 0;
  int published = 0;
  int pause_left = 0;
  bit paused = 0;
  logic [31:0] wr_ptr;

  always_comb begin
    ring.wr_ptr = '0;
    ring.wr_ptr[CTX] = wr_ptr;
    picq.valid = rst_n && (next_pic < pictures);
    picq.entry.ctx = ctx_t'(CTX);
    picq.entry.job = job_t'(next_pic);
    picq.entry.ring_offset = 32'(tb_pic_start(next_pic < pictures ? next_pic : 0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= 32'(tb_pic_start(0));
      pause_left <= fe_pause;
    end else begin
      if (picq.valid && picq.ready) begin
        next_pic <= next_pic + 1;
      end
      if (fe_pause != 0 && !paused && pulses > 5) begin
        if (pause_left == 0) begin
          paused <= 1;
        end else begin
          pause_left <= pause_left - 1;
        end
      end else if (hold_pic >= 0 && wr_ptr == 32'(tb_pic_end(hold_pic) - 32)
                   && (flushes == 0 || cycle < flush_cycle + 1000)) begin
        // Hold the end record back until the picture has been flushed and the reader is idle
      end else if (wr_ptr != 32'(tb_pic_end(pictures - 1)) && (($urandom % fe_rate) < 3)) begin
        wr_ptr <= (wr_ptr + 32 >= 32'(ring_bytes)) ? wr_ptr + 32 - 32'(ring_bytes) : wr_ptr + 32;
      end
    end
  end

  // Memory model with random latency and back-pressure, responses in order
  typedef struct {
    longint due;
    addr_t  addr;
  } rd_req_t;
  rd_req_t rd_queue[$];
  int beat = 0;
  logic [255:0] rsp_word;

  logic req_ready_random;
  always_ff @(posedge clk) req_ready_random <= (($urandom % 3) != 0);
  assign rec_rd.req_ready = rst_n && req_ready_random;

  // Distance of a ring offset from the read pointer
  function automatic int ring_dist(int offset);
    int d = offset - int'(ring.rd_ptr[CTX]);
    if (d < 0) d += ring_bytes;
    return d;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && rec_rd.req_valid && rec_rd.req_ready) begin
      rd_req_t r;
      int offset;
      longint last_due;
      offset = int'(rec_rd.req_addr - IBUF_BASE - addr_t'(IBUF_RING_OFFSET));
      if (offset < 0 || offset + 64 > ring_bytes || rec_rd.req_ctx != ctx_t'(CTX)) begin
        $display("bectl: read outside the ring at %h", rec_rd.req_addr);
        errors++;
      end
      if (ring_dist(
              offset
          ) >= ring_dist(
              int'(wr_ptr)
          ) && ring_dist(
              offset + 32
          ) >= ring_dist(
              int'(wr_ptr)
          )) begin
        $display("bectl: read of offset %0d at or past the write pointer %0d", offset, wr_ptr);
        errors++;
      end else if (tb_pic_end(pictures - 1) > tb_pic_start(0) && offset >= int'(wr_ptr)) begin
        // Check against the write pointer alone when the pictures do not wrap, so that a read
        // pointer that has run ahead of it cannot hide the read
        $display("bectl: read of offset %0d past the write pointer %0d", offset, wr_ptr);
        errors++;
      end
      last_due = (rd_queue.size() > 0) ? rd_queue[$].due : 0;
      r.due = longint'(cycle) + 20 + longint'($urandom % 130);
      if (r.due <= last_due) r.due = last_due + 1;
      r.addr = rec_rd.req_addr;
      rd_queue.push_back(r);
    end
  end

  always_comb begin
    rec_rd.rsp_valid = 1'b0;
    rec_rd.rsp_last = 1'b0;
    rec_rd.rsp_err = 1'b0;
    rec_rd.rsp_data = '0;
    rsp_word = '0;
    if (rst_n && rd_queue.size() > 0 && rd_queue[0].due <= longint'(cycle)) begin
      tb_ring_word(int'(rd_queue[0].addr - IBUF_BASE - addr_t'(IBUF_RING_OFFSET)) + 32 * beat,
                   rsp_word);
      rec_rd.rsp_valid = 1'b1;
      rec_rd.rsp_last  = (beat == 1);
      rec_rd.rsp_data  = rsp_word;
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
        if (sync.pulse) begin
          busy[s] <= (fast || ($urandom % 3) == 0) ? 0 : int'($urandom % 60);
          stage_ready[s] <= 1'b0;
        end else if (sync.flush) begin
          busy[s] <= 0;
          stage_ready[s] <= 1'b1;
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

  // Stand-in dbf: report the picture after its last macroblock, or after a flush
  always_ff @(posedge clk) begin
    picdone.valid <= 1'b0;
    picdone.info  <= '0;
    if (rst_n) begin
      if (sync.pic_start) begin
        reported <= 0;
      end
      if (!reported && done_delay < 0 && ((sync.step_valid[6] && sync.step_ctrl[6].last_in_pic
          && stage_ready[6]) || sync.flush)) begin
        done_delay <= int'($urandom % 200);
        picdone.info.aborted <= sync.flush;
      end else if (done_delay == 0) begin
        picdone.valid <= 1'b1;
        reported <= 1;
        done_delay <= -1;
        pics_done <= pics_done + 1;
      end else if (done_delay > 0) begin
        done_delay <= done_delay - 1;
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
      if (sync.pulse) begin
        pulses <= pulses + 1;
        if (!(sync.mvp_ready && sync.inter_ready && sync.itq_ready && sync.intra_ready
              && sync.dbf_ready)) begin
          $display("bectl: pulse while a stage is busy");
          errors <= errors + 1;
        end
      end
      check_step0 <= sync.pulse;
      if ($test$plusargs("trace") && sync.pulse)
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
        $display("bectl: flush at cycle %0d, state %0d, steps %b, readies %b", cycle, dut.state,
                 sync.step_valid, stage_ready);
        flushes <= flushes + 1;
        flush_cycle <= cycle;
        tb_flush();
      end
      if (sync.pulse && pulses == 0) begin
        start_cycle <= cycle;
      end
    end
  end

  // Run one case
  initial begin
    if (!$value$plusargs("case=%d", case_id)) case_id = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    pictures   = 4;
    ring_bytes = tb_ring_bytes();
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
      default: begin
      end
    endcase
    void'(tb_build(seed, pictures, (case_id == 3) ? ring_bytes - 1024 : 96));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < MAX_CYCLES && !(pics_done + dropped == pictures && !rec_rd.rsp_valid))
    @(posedge clk);
    repeat (20) @(posedge clk);
    if (fence_case != 0) begin
      $display("bectl: fence dropped %0d queued pictures", dropped);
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
    if (ring.rd_ptr[CTX] != 32'(tb_pic_end(pictures - 1)) && want_flushes == 0) begin
      $display("bectl: read pointer %0d, expected %0d", ring.rd_ptr[CTX], tb_pic_end(pictures - 1));
      errors++;
    end
    if (fast) begin
      $display(
          "bectl: %0d words per macroblock on average, %0d cycles per macroblock from first pulse",
          (tb_pic_end(pictures - 1) - tb_pic_start(0)) / 32 / mbs, (cycle - start_cycle) / mbs);
    end
    $display("bectl: case %0d seed %0d: %0d macroblocks, %0d pulses, %0d cycles, %s", case_id,
             seed, mbs, pulses, cycle, (errors == 0) ? "passed" : "FAILED");
    $finish;
  end

endmodule
