// ntv_refc unit testbench
module tb_refc;
  import ntv_pkg::*;

  localparam int unsigned SLOTS = 8;
  localparam ctx_t CTX_ID[2] = '{ctx_t'(3), ctx_t'(6)};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_motion_if motion ();
  ntv_mem_rd_if ref_rd ();
  ntv_refwin_if win ();
  ntv_ctxtab_if ctxtab ();

  ntv_refc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .motion(motion),
      .ref_rd(ref_rd),
      .win(win),
      .ctxtab(ctxtab)
  );

  int seed = 1;
  int mbs = 60;
  int frame_order = 1;
  int field_pic = 0;  // the predicted picture is a field that reads fields
  int bottom_pic = 0;
  int mbaff = 0;  // the predicted picture is an MBAFF frame with field and frame pairs
  bit pair_field = 0;
  int gate = 0;  // cycles left before the next macroblock's windows are taken
  int mode = 0;
  int direct_8x8 = 0;  // direct_8x8_inference_flag of the B slice in mode 5
  int handover = 0;  // a flush holds a read offered and the next picture is of the other context
  int ready_pct = 67;
  int start_addr = 0;
  int disrupt = 0;
  int dropped = 0;
  mv_t global_mv;
  longint first_cycle = -1;
  longint last_cycle = 0;
  int errors = 0;
  int width_mbs;
  int height_mbs;
  addr_t dpb_base;
  addr_t ctx_base[2];
  int pic_ctx = 0;
  job_t pic_job;
  job_t ctx_job[2];
  int slot_bytes;
  int pages;
  slot_t list_slot[2][32];
  bit list_bottom[2][32];
  longint cycle = 0;
  longint read_bytes = 0;
  longint used_samples = 0;
  longint mb_cycles = 0;
  int mbs_done = 0;
  mb_motion_t served[$];
  int served_conceal[$];  // slot of a concealed macroblock's reference, or -1
  int served_bottom[$];  // parity of a concealed macroblock's reference
  logic [15:0] served_merged[$];  // blocks of direct quadrants with one motion
  longint served_at[$];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("refc: %0d: %s", cycle, what);
  endtask

  // Slot contents: a hash of the byte address
  int epoch = 0;

  function automatic logic [7:0] mem_byte(input addr_t a);
    logic [39:0] h;
    h = a ^ (a >> 9) ^ (a >> 17) ^ (a >> 27);
    return h[7:0] ^ 8'h5a ^ 8'(epoch * 37);
  endfunction

  // Stimulus comes from its own generator, so that it does not depend on the design's timing
  longint unsigned stimulus_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int draw(input int low, input int high);
    stimulus_state ^= stimulus_state << 13;
    stimulus_state ^= stimulus_state >> 7;
    stimulus_state ^= stimulus_state << 17;
    return low + int'(stimulus_state % longint'(high - low + 1));
  endfunction

  function automatic int clampi(input int v, input int hi);
    return v < 0 ? 0 : (v > hi ? hi : v);
  endfunction

  // Reference samples through the tiled layout, clamped to the picture
  function automatic logic [7:0] luma(input int slot, input int x, input int y);
    int page, yl, brow, line, block, pc;
    x = clampi(x, 16 * width_mbs - 1);
    y = clampi(y, 16 * height_mbs - 1);
    pc = (width_mbs + 1) / 2;
    page = (y / 32) * pc + x / 32;
    yl = y % 32;
    brow = frame_order ? yl / 4 : (yl % 2) * 4 + (yl / 2) / 4;
    line = frame_order ? yl % 4 : (yl / 2) % 4;
    block = brow * 2 + (x / 16) % 2;
    return mem_byte(
        dpb_base + addr_t'(slot) * addr_t'(slot_bytes)
                    + addr_t'(page * 2048 + block * 64 + line * 16 + x % 16)
    );
  endfunction

  function automatic logic [7:0] chroma(input int slot, input int x, input int y, input int comp);
    int page, yl, brow, line, block, pc;
    x = clampi(x, 8 * width_mbs - 1);
    y = clampi(y, 8 * height_mbs - 1);
    pc = (width_mbs + 1) / 2;
    page = (y / 16) * pc + x / 16;
    yl = y % 16;
    brow = frame_order ? yl / 4 : (yl % 2) * 2 + (yl / 2) / 4;
    line = frame_order ? yl % 4 : (yl / 2) % 4;
    block = brow * 2 + (x / 8) % 2;
    return mem_byte(
        dpb_base + addr_t'(slot) * addr_t'(slot_bytes)
                    + addr_t'(page * 2048 + 1024 + block * 64 + line * 16 + (x % 8) * 2 + comp)
    );
  endfunction

  // Samples of one field: field lines are clamped to the field, then taken from the frame
  function automatic logic [7:0] luma_field(input int slot, input int x, input int y,
                                            input int bottom);
    return luma(slot, x, 2 * clampi(y, 8 * height_mbs - 1) + bottom);
  endfunction

  function automatic logic [7:0] chroma_field(input int slot, input int x, input int y,
                                              input int comp, input int bottom);
    return chroma(slot, x, 2 * clampi(y, 4 * height_mbs - 1) + bottom, comp);
  endfunction

  // Chroma vector of a field that reads the other parity (Table 8-10)
  function automatic mv_t chroma_mv(input mv_t mv, input int ref_bottom, input int field_read,
                                    input int cur_bottom);
    mv_t adjusted;
    adjusted = mv;
    if (field_read != 0 && ref_bottom != cur_bottom)
      adjusted.y = mv.y + (cur_bottom ? 16'sd2 : -16'sd2);
    return adjusted;
  endfunction

  // Context whose slots hold an address, or -1
  function automatic int owner_of(input addr_t a);
    int owner;
    owner = -1;
    for (int k = 0; k < 2; k++) begin
      if (a >= ctx_base[k] && a + 64 <= ctx_base[k] + addr_t'(SLOTS) * addr_t'(slot_bytes)
          && ((a - ctx_base[k]) % addr_t'(slot_bytes)) < addr_t'(pages * 2048))
        owner = k;
    end
    return owner;
  endfunction

  // Handover: the read offered at the flush, and the reads of the flushed picture taken after it
  bit hold_port = 0;
  int stale_ctx = -1;
  bit stale_offered = 0;
  addr_t stale_addr;
  int stale_taken = 0;
  int stale_flushes = 0;

  // Memory: random acceptance and latency, responses in order
  addr_t rd_addr_q[$];
  longint rd_due_q[$];
  int rsp_beat = 0;

  always @(posedge clk) begin
    ref_rd.req_ready <= rst_n && !hold_port && ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    ref_rd.rsp_valid <= 1'b0;
    ref_rd.rsp_last  <= 1'b0;
    ref_rd.rsp_err   <= 1'b0;
    if (rst_n && ref_rd.req_valid && !sync.refc_read_pending)
      fail("read offered while refc_read_pending is low");
    if (rst_n && handover != 0 && sync.flush) begin
      stale_ctx = pic_ctx;
      stale_offered = ref_rd.req_valid;
      stale_addr = ref_rd.req_addr;
      stale_taken = 0;
      if (ref_rd.req_valid) stale_flushes++;
      $display("refc: %0d: flush of context %0d job %0d, read %s", cycle, CTX_ID[pic_ctx], pic_job,
               ref_rd.req_valid ? $sformatf("%h offered", ref_rd.req_addr) : "none offered");
    end
    if (rst_n && ref_rd.req_valid && ref_rd.req_ready) begin
      addr_t a;
      int owner;
      a = ref_rd.req_addr;
      owner = owner_of(a);
      if (a[5:0] != '0) fail($sformatf("unaligned read at %h", a));
      if (owner < 0 || (handover == 0 && owner != 0)) begin
        fail($sformatf("read at %h outside the pictures of the slots", a));
      end else begin
        // A read carries the context whose slots it reads and the job of that context's picture
        if (ref_rd.req_ctx != CTX_ID[owner] || ref_rd.req_job != ctx_job[owner])
          fail($sformatf(
               "read at %h of context %0d job %0d carries context %0d job %0d",
               a,
               CTX_ID[owner],
               ctx_job[owner],
               ref_rd.req_ctx,
               ref_rd.req_job
               ));
        // Only the read offered at the flush goes out for the flushed picture
        if (owner == stale_ctx && owner != pic_ctx) begin
          stale_taken++;
          $display("refc: %0d: read %h of the flushed picture taken with context %0d job %0d",
                   cycle, a, ref_rd.req_ctx, ref_rd.req_job);
          if (!stale_offered || a != stale_addr || stale_taken > 1)
            fail($sformatf("read %h of the flushed picture was not the one offered at the flush", a
                 ));
        end
      end
      rd_addr_q.push_back(a);
      rd_due_q.push_back(cycle + longint'($urandom_range(5, 120)));
      read_bytes += 64;
    end
    if (rd_addr_q.size() != 0 && rd_due_q[0] <= cycle) begin
      for (int b = 0; b < 32; b++) begin
        ref_rd.rsp_data[8*b+:8] <= mem_byte(rd_addr_q[0] + addr_t'(32 * rsp_beat + b));
      end
      ref_rd.rsp_valid <= 1'b1;
      ref_rd.rsp_last  <= (rsp_beat == 1);
      if (rsp_beat == 1) begin
        void'(rd_addr_q.pop_front());
        void'(rd_due_q.pop_front());
      end
      rsp_beat = 1 - rsp_beat;
    end
  end

  // Windows: check every sample and the coverage of each block
  logic [26:0][23:0][ 7:0] got;
  logic [ 1:0][ 1:0][15:0] covered;

  function automatic int blk_x(input int b);
    return ((b >> 2) & 1) * 8 + (b & 1) * 4;
  endfunction
  function automatic int blk_y(input int b);
    return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4;
  endfunction

  // The next macroblock's windows wait for a pulse after the last window of a macroblock
  always @(posedge clk) begin
    if (gate > 0) gate <= gate - 1;
    win.ready <= rst_n && (gate == 0) && !(win.valid && win.ready && win.last_of_mb)
        && ($urandom_range(
        1, 100
    ) <= ready_pct);
  end

  always @(posedge clk) begin
    // A beat in the cycle of a flush is dropped on both sides
    if (rst_n && win.valid && win.ready && !sync.flush) begin
      for (int r = 0; r < 9; r++) got[32'(win.row)+r] = win.samples[r];
      if (win.last) begin
        mb_motion_t m;
        int lines, bytes, w4, h4, slot, x0, y0, bad, ref_bottom;
        int field_mb, field_read, cur_bottom, ref_idx, entry, row;
        mv_t mv;
        if (served.size() == 0) begin
          fail("window with no macroblock in service");
        end else begin
          m = served[0];
          w4 = int'(win.width4) + 1;
          h4 = int'(win.height4) + 1;
          // Field macroblocks of an MBAFF frame take field ref_idx of entry ref_idx / 2 (8.4.2.1)
          field_mb = int'(mbaff != 0 && m.field && served_conceal[0] < 0);
          field_read = int'(field_pic != 0 || field_mb != 0);
          cur_bottom = field_pic != 0 ? bottom_pic : (field_mb != 0 ? int'(m.mb_y[0]) : 0);
          ref_idx = int'(m.blocks[win.block].ref_idx[win.list]);
          entry = field_mb != 0 ? ref_idx / 2 : ref_idx;
          row = field_mb != 0 ? int'(m.mb_y) / 2 : int'(m.mb_y);
          slot = (served_conceal[0] >= 0) ? served_conceal[0] : int'(list_slot[win.list][entry]);
          if (served_conceal[0] >= 0) ref_bottom = served_bottom[0];
          else if (field_mb != 0) ref_bottom = cur_bottom ^ (ref_idx % 2);
          else ref_bottom = int'(list_bottom[win.list][entry]);
          mv = win.chroma ? chroma_mv(m.blocks[win.block].mv[win.list], ref_bottom, field_read,
                                      cur_bottom) : m.blocks[win.block].mv[win.list];
          bad = 0;
          if (mv != win.mv || !m.blocks[win.block].pred_flags[win.list])
            fail($sformatf("window of block %0d list %0d has the wrong motion", win.block, win.list
                 ));
          if (win.pred_flags != m.blocks[win.block].pred_flags
              || win.ref_idx != m.blocks[win.block].ref_idx)
            fail($sformatf(
                 "window of block %0d list %0d has the wrong references", win.block, win.list));
          if (!win.chroma) begin
            lines = 4 * h4 + 5;
            bytes = 4 * w4 + 5;
            x0 = 16 * int'(m.mb_x) + blk_x(int'(win.block)) + (int'(win.mv.x) >>> 2) - 2;
            y0 = 16 * row + blk_y(int'(win.block)) + (int'(win.mv.y) >>> 2) - 2;
            for (int r = 0; r < lines; r++)
            for (int c = 0; c < bytes; c++)
            if (got[r][c] != (field_read ? luma_field(
                    slot, x0 + c, y0 + r, ref_bottom
                ) : luma(
                    slot, x0 + c, y0 + r
                )))
              bad++;
          end else begin
            lines = 2 * h4 + 1;
            bytes = 2 * (2 * w4 + 1);
            x0 = 8 * int'(m.mb_x) + blk_x(int'(win.block)) / 2 + (int'(win.mv.x) >>> 3);
            y0 = 8 * row + blk_y(int'(win.block)) / 2 + (int'(mv.y) >>> 3);
            for (int r = 0; r < lines; r++)
            for (int c = 0; c < bytes; c++)
            if (got[r][c] != (field_read ? chroma_field(
                    slot, x0 + c / 2, y0 + r, c % 2, ref_bottom
                ) : chroma(
                    slot, x0 + c / 2, y0 + r, c % 2
                )))
              bad++;
          end
          // Count a direct quadrant of one motion as the 8x8 block it predicts, however served
          if (!served_merged[0][win.block]) begin
            used_samples += longint'(lines * bytes);
          end else if (win.block[1:0] == 2'd0) begin
            used_samples += win.chroma ? longint'(5 * 10) : longint'(13 * 13);
          end
          if (bad != 0)
            fail($sformatf(
                 "macroblock %0d window block %0d list %0d chroma %0d: %0d samples differ",
                 m.mb_addr,
                 win.block,
                 win.list,
                 win.chroma,
                 bad
                 ));
          for (int b = 0; b < 16; b++) begin
            if (blk_x(
                    b
                ) >= blk_x(
                    int'(win.block)
                ) && blk_x(
                    b
                ) < blk_x(
                    int'(win.block)
                ) + 4 * w4 && blk_y(
                    b
                ) >= blk_y(
                    int'(win.block)
                ) && blk_y(
                    b
                ) < blk_y(
                    int'(win.block)
                ) + 4 * h4) begin
              if (covered[win.chroma][win.list][b]) fail($sformatf("block %0d served twice", b));
              covered[win.chroma][win.list][b] = 1'b1;
              if ((win.chroma ? chroma_mv(
                      m.blocks[b].mv[win.list], ref_bottom, field_read, cur_bottom
                  ) : m.blocks[b].mv[win.list]) != win.mv)
                fail($sformatf("block %0d is inside a window of other motion", b));
            end
          end
          if (win.last_of_mb) begin
            gate = $urandom_range(0, 30);
            for (int b = 0; b < 16; b++)
            for (int l = 0; l < 2; l++)
            for (int ch = 0; ch < 2; ch++)
            if (covered[ch][l][b] != m.blocks[b].pred_flags[l])
              fail($sformatf(
                   "macroblock %0d block %0d list %0d chroma %0d coverage", m.mb_addr, b, l, ch));
            covered = '0;
            mb_cycles += cycle - served_at[0];
            mbs_done++;
            last_cycle = cycle;
            void'(served.pop_front());
            void'(served_conceal.pop_front());
            void'(served_bottom.pop_front());
            void'(served_merged.pop_front());
            void'(served_at.pop_front());
          end
        end
      end
    end
  end

  // Record taken by ntv_refc: remember it for the window checks
  always @(posedge clk) begin
    if (rst_n && motion.valid && motion.ready) begin
      served.push_back(motion.motion);
      served_at.push_back(cycle);
      if (first_cycle < 0) first_cycle = cycle;
    end
  end

  task automatic send_word(input bc_kind_e kind, input int index, input beat_t data);
    recbc.valid <= 1'b1;
    recbc.kind <= kind;
    recbc.index <= 6'(index);
    recbc.slice_slot <= 3'd2;
    recbc.data <= data;
    recbc.last <= 1'b0;
    @(posedge clk);
  endtask

  // Picture start, in the first cycle out of reset when one ends, then the slice lists
  task automatic start_picture();
    sync.pic_start <= 1'b1;
    sync.pic.ctx   <= CTX_ID[pic_ctx];
    sync.pic.job   <= pic_job;
    ctx_job[pic_ctx] = pic_job;
    rst_n <= 1'b1;
    @(posedge clk);
    sync.pic_start <= 1'b0;
    begin
      slice_rec_t first_word;
      first_word = '0;
      first_word.kind = REC_SLICE;
      first_word.slice_type = (mode == 5) ? SLICE_B : SLICE_P;
      first_word.direct_8x8_inference = direct_8x8 != 0;
      send_word(BC_SLICE, 0, beat_t'(first_word));
    end
    for (int w = 8; w < 40; w++) begin
      ref_entry_t [1:0] pair;
      pair = '0;
      for (int e = 0; e < 2; e++) begin
        int list, idx;
        list = (w - 8) / 16;
        idx = 2 * ((w - 8) % 16) + e;
        list_slot[list][idx] = slot_t'(draw(0, SLOTS - 1));
        list_bottom[list][idx] = field_pic ? 1'(draw(0, 1)) : 1'b0;
        pair[e].valid = 1'b1;
        pair[e].slot = list_slot[list][idx];
        pair[e].parity = !field_pic ? FIELD_FRAME : (list_bottom[list][idx] ? FIELD_BOTTOM : FIELD_TOP);
      end
      send_word(BC_SLICE, w, beat_t'(pair));
    end
    recbc.valid <= 1'b0;
    @(posedge clk);
  endtask

  // Abandon the picture in mid-traffic by a flush or a reset; the next picture has new contents
  task automatic disrupt_picture();
    repeat (draw(0, 60)) @(posedge clk);
    check_stale();

    // Hold the read port until it has a read offered, so that the flush finds misses queued
    if (handover != 0) begin
      hold_port = 1;
      repeat (2) @(posedge clk);
      for (int k = 0; k < 2000 && !ref_rd.req_valid; k++) @(posedge clk);
      repeat (draw(0, 3)) @(posedge clk);
    end
    if (disrupt == 1) begin
      $display("refc: %0d: flush with %0d macroblocks in service", cycle, served.size());
      sync.flush <= 1'b1;
      @(posedge clk);
      sync.flush <= 1'b0;
    end else begin
      $display("refc: reset with %0d macroblocks in service", served.size());
      rst_n <= 1'b0;
      @(posedge clk);
      rd_addr_q.delete();
      rd_due_q.delete();
      rsp_beat = 0;
      repeat (4) begin
        @(posedge clk);
        if (motion.ready || ref_rd.req_valid || win.valid) fail("a port is active in reset");
      end
    end
    dropped += served.size();
    served.delete();
    served_conceal.delete();
    served_bottom.delete();
    served_merged.delete();
    served_at.delete();
    covered = '0;
    epoch++;
    repeat (draw(
        0, 10
    )) begin
      @(posedge clk);
      if (win.valid) fail("window offered after the picture was abandoned");
    end

    // Start the next picture in the other context with a new job, then release the port
    if (handover != 0) begin
      pic_ctx  = 1 - pic_ctx;
      pic_job  = pic_job + 1'b1;
      dpb_base = ctx_base[pic_ctx];
    end
    start_picture();
    if (handover != 0) begin
      repeat (draw(0, 20)) @(posedge clk);
      hold_port = 0;
    end
  endtask

  // The read offered at a flush is kept until taken
  task automatic check_stale();
    if (stale_ctx >= 0 && stale_offered && stale_taken == 0)
      fail("the read offered at the flush was never taken");
    stale_ctx = -1;
  endtask

  function automatic mv_t random_mv();
    mv_t mv;
    if (mode == 1 || mode == 3 || mode == 5) begin
      mv.x = global_mv.x + 16'(draw(0, 16)) - 16'sd8;
      mv.y = global_mv.y + 16'(draw(0, 16)) - 16'sd8;
    end else if (mode == 2) begin
      mv.x = 16'(draw(0, 64)) - 16'sd32;
      mv.y = 16'(draw(0, 64)) - 16'sd32;
    end else if (draw(0, 3) == 0) begin
      mv.x = 16'(draw(0, 32000)) - 16'sd16000;
      mv.y = 16'(draw(0, 32000)) - 16'sd16000;
    end else begin
      mv.x = 16'(draw(0, 256)) - 16'sd128;
      mv.y = 16'(draw(0, 256)) - 16'sd128;
    end
    return mv;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mbs=%d", mbs));
    void'($value$plusargs("frame=%d", frame_order));
    void'($value$plusargs("field_pic=%d", field_pic));
    void'($value$plusargs("mbaff=%d", mbaff));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("disrupt=%d", disrupt));
    void'($value$plusargs("direct8x8=%d", direct_8x8));
    void'($value$plusargs("handover=%d", handover));
    void'($urandom(seed));
    stimulus_state = stimulus_state ^ longint'(seed);
    width_mbs  = draw(2, 9);
    height_mbs = draw(2, 6);
    // Streams: 1920x1088 in raster order from a random row, with motion around a global vector
    if (mode != 0) begin
      width_mbs   = 120;
      height_mbs  = 68;
      start_addr  = width_mbs * draw(0, 60);
      global_mv.x = 16'(draw(0, 256)) - 16'sd128;
      global_mv.y = 16'(draw(0, 128)) - 16'sd64;
    end
    // A field picture has an even frame height and reads parity-split references
    if (field_pic != 0) begin
      height_mbs  = 2 * ((height_mbs + 1) / 2);
      frame_order = 0;
      bottom_pic  = draw(0, 1);
    end
    // An MBAFF frame has whole pairs and parity-split references
    if (mbaff != 0) begin
      height_mbs  = 2 * ((height_mbs + 1) / 2);
      frame_order = 0;
      start_addr  = 2 * start_addr;
    end
    pages = ((width_mbs + 1) / 2) * ((height_mbs + 1) / 2);
    slot_bytes = pages * 2048 + 4096;
    // The second context's DPB and the job come from the seed, so the stimulus stays as it was
    ctx_base[0] = addr_t'(draw(1, 200)) << 28;
    ctx_base[1] = ctx_base[0] + (addr_t'(1 + seed % 50) << 28);
    dpb_base = ctx_base[0];
    pic_job = job_t'(seed);
    recbc.valid = 1'b0;
    covered = '0;
    motion.valid = 1'b0;
    sync.pic_start = 1'b0;
    sync.flush = 1'b0;
    sync.step_valid = '0;
    sync.step_ctrl = '0;
    sync.pic = '0;
    sync.pic.ctx = CTX_ID[0];
    sync.pic.job = pic_job;
    sync.pic.width_mbs = 9'(width_mbs);
    sync.pic.height_mbs = 8'(height_mbs);
    sync.pic.frame_mbs_only = frame_order[0];
    sync.pic.mbaff = mbaff != 0;
    sync.pic.chroma_format = 2'd1;
    sync.pic.structure = field_pic == 0 ? FIELD_FRAME : (bottom_pic ? FIELD_BOTTOM : FIELD_TOP);
    ctxtab.entry = '0;
    for (int k = 0; k < 2; k++) begin
      ctxtab.entry[CTX_ID[k]].open = 1'b1;
      ctxtab.entry[CTX_ID[k]].dpb_base = ctx_base[k];
      ctxtab.entry[CTX_ID[k]].slot_bytes = 32'(slot_bytes);
    end
    ctxtab.cpl_base  = '0;
    ctxtab.cpl_bytes = '0;
    repeat (5) begin
      @(posedge clk);
      if (motion.ready || ref_rd.req_valid || win.valid) fail("a port is active in reset");
    end
    begin
      string picture;
      picture = "";
      if (field_pic != 0) picture = bottom_pic ? ", bottom field" : ", top field";
      if (mbaff != 0) picture = ", MBAFF frame";
      $display("refc: %0dx%0d macroblocks, %s line order%s", width_mbs, height_mbs,
               frame_order ? "frame" : "field", picture);
    end
    start_picture();

    for (int i = 0; i < mbs; i++) begin
      mb_rec_t rec;
      mb_motion_t m;
      logic [15:0] merged;
      int addr;
      bit conceal;
      if (disrupt != 0 && (i == mbs / 3 || i == 2 * mbs / 3)) disrupt_picture();
      addr = (start_addr + i) % (width_mbs * height_mbs / (field_pic ? 2 : 1));
      rec = '0;
      rec.kind = REC_MB;
      rec.mb_addr = 16'(addr);
      rec.mb_x = 8'(addr % width_mbs);
      rec.mb_y = 8'(addr / width_mbs);
      // Place MBAFF macroblocks by pair, with a random field decoding flag per pair
      if (mbaff != 0) begin
        addr = (start_addr + i) % (width_mbs * height_mbs);
        rec.mb_addr = 16'(addr);
        rec.mb_x = 8'((addr / 2) % width_mbs);
        rec.mb_y = 8'(2 * ((addr / 2) / width_mbs) + addr % 2);
        if (addr % 2 == 0) pair_field = 1'(draw(0, 1));
        rec.field = pair_field;
      end
      rec.mb_class = (draw(0, 5) == 0) ? MB_P_SKIP : MB_INTER;
      // Some macroblocks of the random cases are concealed from a picture outside the lists
      conceal = (mode == 0) && (draw(0, 7) == 0);
      if (conceal) rec.mb_class = MB_P_SKIP;
      rec.part = part_e'(draw(0, 3));
      for (int q = 0; q < 4; q++) rec.sub_part[q] = 2'(draw(0, 3));
      if (mode >= 2 && mode <= 4) begin
        rec.mb_class = MB_INTER;
        rec.part = PART_8X8;
        rec.sub_part = {4{SUB_4X4}};
      end
      // Mode 5 mixes B_Skip, B_Direct_16x16 and B_8x8 with direct and other sub-macroblocks
      if (mode == 5) begin
        case (draw(0, 3))
          0: rec.mb_class = MB_B_SKIP;
          1: rec.mb_class = MB_B_DIRECT;
          default: rec.mb_class = MB_INTER;
        endcase
        if (rec.mb_class == MB_INTER && draw(0, 2) != 0) rec.part = PART_8X8;
        for (int q = 0; q < 4; q++) rec.sub_pred[q] = 2'(draw(0, 3));
      end
      m = '0;
      m.mb_addr = rec.mb_addr;
      m.mb_x = rec.mb_x;
      m.mb_y = rec.mb_y;
      m.field = rec.field;
      m.slice_slot = 3'd2;
      // Motion shared by the blocks of each partition, and by those of a direct quadrant when
      // direct_8x8_inference_flag is set
      merged = '0;
      for (int b = 0; b < 16; b++) begin
        int first;
        int q;
        bit direct;
        q = b / 4;
        direct = rec.mb_class inside {MB_B_SKIP, MB_B_DIRECT}
            || (mode == 5 && rec.mb_class == MB_INTER && rec.part == PART_8X8
                && rec.sub_pred[q] == PRED_DIRECT);
        if (direct && direct_8x8 != 0) merged[b] = 1'b1;
        if (direct) first = (direct_8x8 != 0) ? 4 * q : b;
        else if (rec.mb_class == MB_P_SKIP || rec.part == PART_16X16) first = 0;
        else if (rec.part == PART_16X8) first = (b < 8) ? 0 : 8;
        else if (rec.part == PART_8X16) first = ((b / 4) % 2) * 4;
        else if (rec.sub_part[q] == SUB_8X8) first = 4 * q;
        else if (rec.sub_part[q] == SUB_8X4) first = b & ~1;
        else if (rec.sub_part[q] == SUB_4X8) first = b & ~2;
        else first = b;
        if (first == b) begin
          int flags;
          flags = (rec.mb_class == MB_P_SKIP) ? 1 : ((mode >= 2 && mode <= 4) ? 3 : draw(1, 3));
          if ((direct || (rec.part == PART_8X8 && rec.mb_class == MB_INTER)) && b != 4 * q) begin
            flags = m.blocks[4*q].pred_flags;
          end
          m.blocks[b].pred_flags = 2'(flags);
          for (int l = 0; l < 2; l++) begin
            if (flags[l]) begin
              m.blocks[b].ref_idx[l] = 5'(draw(0, (mode == 1 || mode == 3 || mode == 5) ? 1 : 31));
              m.blocks[b].mv[l] = random_mv();
            end
          end
          if ((direct || (rec.part == PART_8X8 && rec.mb_class == MB_INTER)) && b != 4 * q) begin
            m.blocks[b].ref_idx = m.blocks[4*q].ref_idx;
          end
        end else begin
          m.blocks[b] = m.blocks[first];
        end
      end
      // Mode 4 points every luma window of the macroblock at the same three lines of one set
      if (mode == 4) begin
        int target_set;
        target_set = draw(0, 15);
        for (int b = 0; b < 16; b++) begin
          for (int l = 0; l < 2; l++) begin
            int slot, spread, col, row;
            slot = int'(list_slot[l][m.blocks[b].ref_idx[l]]);
            spread = target_set ^ ((slot & 7) << 1) ^ (((slot >> 3) & 3) << 2);
            col = 8 * (int'(m.mb_x) / 8) + 2 * ((spread >> 2) & 3);
            row = 16 * ((4 * int'(m.mb_y)) / 16) + 4 * (spread & 3);
            m.blocks[b].mv[l].x =
                16'(4 * (16 * col + 2 - 16 * int'(m.mb_x) - blk_x(b)) + draw(0, 3));
            m.blocks[b].mv[l].y =
                16'(4 * (4 * row + 2 - 16 * int'(m.mb_y) - blk_y(b)) + draw(0, 3));
          end
        end
      end
      if (conceal) begin
        conceal_rec_t word;
        word = '0;
        word.kind = REC_CONCEAL;
        word.words = 8'd1;
        word.first_mb = rec.mb_addr;
        word.count = 16'd1;
        word.mode = CONCEAL_TEMPORAL;
        word.ref_pic.valid = 1'b1;
        word.ref_pic.slot = slot_t'(draw(0, SLOTS - 1));
        m.field = 1'b0;
        word.ref_pic.parity = !field_pic ?
            FIELD_FRAME : (draw(0, 1) ? FIELD_BOTTOM : FIELD_TOP);
        served_conceal.push_back(int'(word.ref_pic.slot));
        served_merged.push_back('0);
        served_bottom.push_back(word.ref_pic.parity == FIELD_BOTTOM);
        for (int b = 0; b < 16; b++) begin
          m.blocks[b].pred_flags = 2'b01;
          m.blocks[b].ref_idx = '0;
          m.blocks[b].mv[1] = '0;
          m.blocks[b].mv[0] = m.blocks[0].mv[0];
        end
        send_word(BC_CONCEAL, 0, beat_t'(word));
      end else begin
        served_conceal.push_back(-1);
        served_bottom.push_back(0);
        served_merged.push_back(merged);
        send_word(BC_MB_HEADER, 0, beat_t'(rec));
      end
      recbc.valid   <= 1'b0;
      motion.valid  <= 1'b1;
      motion.motion <= m;
      @(posedge clk);
      while (!motion.ready) @(posedge clk);
      motion.valid <= 1'b0;
    end
    repeat (200000) begin
      @(posedge clk);
      if (mbs_done + dropped == mbs) break;
    end
    if (mbs_done + dropped != mbs) fail($sformatf("%0d of %0d macroblocks served", mbs_done, mbs));
    check_stale();
    if (handover != 0) begin
      $display("refc: %0d of 2 flushes found a read offered", stale_flushes);
      if (stale_flushes == 0) fail("no flush found a read offered");
    end
    $display(
        "refc: %0d macroblocks, %0d cycles per macroblock, average latency %0d cycles, read bytes %0d for %0d window samples (%0d.%02d times)",
        mbs_done, mbs_done ? (last_cycle - first_cycle) / mbs_done : 0,
        mbs_done ? mb_cycles / mbs_done : 0, read_bytes, used_samples,
        used_samples ? read_bytes / used_samples : 0,
        used_samples ? (read_bytes * 100 / used_samples) % 100 : 0);
    if (errors == 0) $display("refc: seed %0d passed", seed);
    else $display("refc: seed %0d failed with %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #100000000;
    $display("refc: time-out");
    $finish;
  end

endmodule
