// ntv_mvp unit testbench
module tb_mvp;
  import ntv_pkg::*;

  import "DPI-C" function int tb_mvp_setup(
    input int seed,
    input int picture
  );
  import "DPI-C" function void tb_mvp_pic(output bit [255:0] word);
  import "DPI-C" function int tb_mvp_word_count(input int mb);
  import "DPI-C" function void tb_mvp_word(
    input int mb,
    input int i,
    output int kind,
    output int index,
    output int slot,
    output int last,
    output bit [255:0] data
  );
  import "DPI-C" function void tb_mvp_ctrl(
    input int mb,
    output bit [255:0] header,
    output int slot,
    output int conceal
  );
  import "DPI-C" function void tb_mvp_expect(
    input  int mb,
    input  int block,
    output int flags,
    output int ref0,
    output int ref1,
    output int mv0,
    output int mv1
  );
  import "DPI-C" function void tb_mvp_store(
    input int mb,
    input int beat,
    output bit [255:0] data
  );
  import "DPI-C" function int tb_mvp_kind(input int mb);
  import "DPI-C" function int tb_mvp_store_offset(input int mb);
  import "DPI-C" function void tb_mvp_col_errors(input int enable);
  import "DPI-C" function void tb_mvp_b_conceal(input int enable);
  import "DPI-C" function int tb_mvp_b_conceal_count();
  import "DPI-C" function int tb_mvp_run_kind();
  import "DPI-C" function void tb_mvp_mbaff_direct(input int enable);
  import "DPI-C" function void tb_mvp_wide(input int width_mbs);
  import "DPI-C" function int tb_mvp_pair_count(input int kind);
  import "DPI-C" function void tb_mvp_split_col(input int enable);
  import "DPI-C" function int tb_mvp_split_col_count();
  import "DPI-C" function void tb_mvp_col_beat(
    input int slot,
    input int offset,
    output bit [255:0] data
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_motion_if to_refc ();
  ntv_motion_if to_dbf ();
  ntv_mem_rd_if col_rd ();
  ntv_mem_wr_if motion_wr ();
  ntv_ctxtab_if ctxtab ();

  ntv_mvp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync),
      .recbc(recbc),
      .to_refc(to_refc),
      .to_dbf(to_dbf),
      .col_rd(col_rd),
      .motion_wr(motion_wr),
      .ctxtab(ctxtab)
  );

  int seed = 1;
  int pictures = 3;
  int disrupt = 0;
  bit release_reset = 1'b1;
  bit disrupted;
  int errors = 0;
  int checked_mbs = 0;
  int mb_total = 0;
  int exp_refc = 0;
  int exp_dbf = 0;
  int wr_mb = 0;
  int wr_beat = 0;
  int mb_count = 0;
  int rsp_pending = 0;
  int cycles_sum = 0;
  int cycles_worst = 0;
  int cycles_count = 0;
  int cycles_now = 0;
  bit timing = 1'b0;
  longint timing_cycle = 0;
  pic_rec_t pic;
  addr_t slot_base;
  mb_ctrl_t ctrl_of[$];
  int rsp_due[$];
  longint cycle = 0;
  int period = 0;
  int col_latency = 120;
  int col_error = 0;
  int b_conceal = 0;
  int mbaff_direct = 1;
  int wide = 0;
  int split_col = 0;
  int wr_hold = 0;
  int hold_first = 0;
  bit hold_writes = 1'b0;
  int held_bursts = 0;
  int col_hold = 0;
  bit hold_reads = 1'b0;
  int tail = 0;
  int tail_hold_left = 0;
  int tail_slices = 0;
  int tail_waits = 0;
  bit pic_closed = 1'b0;
  int flush_read_waiting = 0;
  int flush_read_in_flight = 0;
  bit flush_found_read = 1'b0;
  int col_wait = 0;
  int col_reads = 0;
  int kind_now = 0;
  int kind_next = 0;
  int kind_sum[3] = '{0, 0, 0};
  int kind_worst[3] = '{0, 0, 0};
  int kind_count[3] = '{0, 0, 0};
  longint last_pulse = 0;
  addr_t run_base;
  longint col_due[$];
  addr_t col_addr_q[$];

  // Step inputs of other stages
  assign ctxtab.cpl_base  = '0;
  assign ctxtab.cpl_bytes = '0;
  assign sync.inter_ready = 1'b1;
  assign sync.itq_ready   = 1'b1;
  assign sync.intra_ready = 1'b1;
  assign sync.dbf_ready   = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("mvp: %0d: %s", cycle, what);
  endtask

  // Stop a run whose step 1 never becomes ready, as the back end watchdog would
  localparam longint READY_LIMIT = 20_000;

  task automatic wait_ready_limit(input longint since);
    if (cycle - since > READY_LIMIT) begin
      fail($sformatf("ntv_mvp not ready for %0d cycles", READY_LIMIT));
      $display("mvp: seed %0d failed with %0d errors", seed, errors);
      $finish;
    end
  endtask

  // Co-located reads: fixed latency plus a little jitter, answered in order from slot memory
  always @(posedge clk) begin
    col_rd.req_ready <= rst_n && !hold_reads && ($urandom_range(0, 3) != 0);
    col_rd.rsp_valid <= 1'b0;
    col_rd.rsp_last  <= 1'b0;
    col_rd.rsp_err   <= 1'b0;
    if (!rst_n) begin
      col_due.delete();
      col_addr_q.delete();
    end else begin
      if (col_rd.req_valid && col_rd.req_ready) begin
        col_due.push_back(cycle + longint'(col_latency) + longint'($urandom_range(0, 8)));
        col_addr_q.push_back(col_rd.req_addr);
        col_due.push_back(cycle + longint'(col_latency) + longint'($urandom_range(0, 8)));
        col_addr_q.push_back(col_rd.req_addr + 40'd32);
        col_reads++;
        if (col_rd.req_ctx != pic.ctx || col_rd.req_job != pic.job)
          fail("co-located read context or job");
      end
      if (col_due.size() != 0 && col_due[0] <= cycle) begin
        bit [255:0] data;
        addr_t offset;
        int slot;
        offset = col_addr_q[0] - run_base;
        slot   = int'(offset / addr_t'(ctxtab.entry[pic.ctx].slot_bytes));
        offset = offset % addr_t'(ctxtab.entry[pic.ctx].slot_bytes);
        tb_mvp_col_beat(slot, int'(offset), data);
        col_rd.rsp_valid <= 1'b1;
        col_rd.rsp_data  <= data;
        col_rd.rsp_last  <= col_addr_q[0][5];
        col_rd.rsp_err   <= (col_error != 0);
        void'(col_due.pop_front());
        void'(col_addr_q.pop_front());
      end
    end
  end

  // Release the read port held behind a trailing slice
  always @(posedge clk) begin
    if (tail_hold_left > 0) begin
      tail_hold_left--;
      if (tail_hold_left == 0) hold_reads = 1'b0;
    end
  end

  // A picture is done for the back end once ntv_mvp is ready with no co-located read pending. No
  // read may be offered from then until the next picture starts, or a fence could end ahead of it.
  always @(posedge clk) begin
    if (rst_n && pic_closed && col_rd.req_valid)
      fail("co-located read offered after ntv_mvp reported the picture done");
  end

  // Count flushes that find a co-located read waiting or a response due
  always @(posedge clk) begin
    if (rst_n && sync.flush) flush_found_read <= col_rd.req_valid && !col_rd.req_ready;
    if (rst_n && sync.flush && col_rd.req_valid && !col_rd.req_ready) flush_read_waiting++;
    if (rst_n && sync.flush && col_due.size() != 0) flush_read_in_flight++;
  end

  // Direct macroblocks by mode and whether they found co-located motion
  int direct_spatial = 0;
  int direct_temporal = 0;
  int direct_col_used = 0;
  int direct_frame_to_field = 0;
  int direct_field_to_frame = 0;

  int early_confirmed = 0;
  int early_orphaned = 0;

  // Reads held back a cycle because a list word or a response beat took the RAM port
  int list_port_waits = 0;
  int col_port_waits = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.ref_rd && !u_dut.ref_rd_ready) list_port_waits++;
    if (rst_n && u_dut.u_col.loading && !u_dut.u_col.load_count[2] && !u_dut.u_col.buffer_rd)
      col_port_waits++;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_col.spec_confirm) early_confirmed++;
    if (rst_n && u_dut.u_col.orphan_pop) early_orphaned++;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.direct_start) begin
      if (u_dut.param.direct_spatial) direct_spatial++;
      else direct_temporal++;
      if (u_dut.col_use) direct_col_used++;
      if (u_dut.col_use && u_dut.col_frame) direct_frame_to_field++;
      if (u_dut.col_use && u_dut.col_field) direct_field_to_frame++;
    end
  end

  // Cycles that step 1 waits for co-located motion
  always @(posedge clk) begin
    if (rst_n && u_dut.col_waiting && u_dut.col_take) begin
      col_wait++;
      if (period != 0) begin
        $display("mvp: %0d: step 1 waits for co-located motion of macroblock %0d", cycle, exp_refc);
      end
    end
  end

  // Random ready on both motion ports
  always @(posedge clk) begin
    to_refc.ready <= rst_n && ($urandom_range(0, 3) != 0);
    to_dbf.ready <= rst_n && ($urandom_range(0, 2) != 0);
    motion_wr.req_ready <= rst_n && !hold_writes && ($urandom_range(0, 3) != 0);
  end

  // Compare one motion beat with the model
  task automatic check_motion(input string port, input int mb, input mb_motion_t m);
    int flags, ref0, ref1, mv0, mv1;
    bit [255:0] header;
    int slot, conceal;
    mb_rec_t rec;
    tb_mvp_ctrl(mb, header, slot, conceal);
    rec = mb_rec_t'(header);
    if (m.mb_addr != rec.mb_addr || m.mb_x != rec.mb_x || m.mb_y != rec.mb_y
        || int'(m.slice_slot) != slot)
      fail($sformatf("%s macroblock %0d position or slot differs", port, mb));
    if (m.intra != (rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16, MB_IPCM}))
      fail($sformatf("%s macroblock %0d intra flag differs", port, mb));
    for (int k = 0; k < 16; k++) begin
      tb_mvp_expect(mb, k, flags, ref0, ref1, mv0, mv1);
      if (int'(m.blocks[k].pred_flags) != flags || int'(m.blocks[k].ref_idx[0]) != ref0
          || int'(m.blocks[k].ref_idx[1]) != ref1 || m.blocks[k].mv[0] != mv0
          || m.blocks[k].mv[1] != mv1)
        fail($sformatf(
             "%s macroblock %0d class %0d block %0d: got flags %0d ref %0d/%0d mv %h/%h, model flags %0d ref %0d/%0d mv %h/%h",
             port,
             mb,
             rec.mb_class,
             k,
             m.blocks[k].pred_flags,
             m.blocks[k].ref_idx[0],
             m.blocks[k].ref_idx[1],
             m.blocks[k].mv[0],
             m.blocks[k].mv[1],
             flags,
             ref0,
             ref1,
             mv0,
             mv1
             ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && to_refc.valid && to_refc.ready) begin
      check_motion("to_refc", exp_refc, to_refc.motion);
      exp_refc++;
    end
    if (rst_n && to_dbf.valid && to_dbf.ready) begin
      check_motion("to_dbf", exp_dbf, to_dbf.motion);
      exp_dbf++;
    end
  end

  // Memory write model: check every beat, answer each burst after a random delay
  always @(posedge clk) begin
    motion_wr.rsp_valid <= 1'b0;
    motion_wr.rsp_err   <= 1'b0;
    if (rsp_due.size() != 0 && rsp_due[0] <= cycle) begin
      void'(rsp_due.pop_front());
      motion_wr.rsp_valid <= 1'b1;
      rsp_pending--;
    end
    if (rst_n && motion_wr.req_valid && motion_wr.req_ready) begin
      bit [255:0] header;
      bit [255:0] expect_data;
      int slot, conceal;
      mb_rec_t rec;
      addr_t   expect_addr;
      tb_mvp_ctrl(wr_mb, header, slot, conceal);
      rec = mb_rec_t'(header);
      expect_addr = slot_base + addr_t'(tb_mvp_store_offset(wr_mb)) + addr_t'(64 * (wr_beat / 2));
      tb_mvp_store(wr_mb, wr_beat, expect_data);
      if (motion_wr.req_addr != expect_addr)
        fail($sformatf(
             "motion store of macroblock %0d beat %0d at %h, expected %h",
             wr_mb,
             wr_beat,
             motion_wr.req_addr,
             expect_addr
             ));
      if (motion_wr.req_data != expect_data)
        fail($sformatf(
             "motion store of macroblock %0d beat %0d: %h, expected %h",
             wr_mb,
             wr_beat,
             motion_wr.req_data,
             expect_data
             ));
      if (motion_wr.req_last != wr_beat[0] || motion_wr.req_strb != '1)
        fail("motion store burst framing");
      if (motion_wr.req_ctx != pic.ctx || motion_wr.req_job != pic.job)
        fail("motion store context or job");
      if (wr_beat[0]) begin
        rsp_due.push_back(int'(cycle) + $urandom_range(4, 60));
        rsp_pending++;
      end
      wr_beat = (wr_beat + 1) % 4;
      if (wr_beat == 0) wr_mb++;
    end
  end

  // Cycles from the pulse into step 1 to ready
  always @(posedge clk) begin
    if (timing && cycle > timing_cycle) begin
      cycles_now++;
      if (sync.mvp_ready) begin
        timing = 1'b0;
        cycles_sum += cycles_now;
        cycles_count++;
        if (cycles_now > cycles_worst) cycles_worst = cycles_now;
        kind_sum[kind_now] += cycles_now;
        kind_count[kind_now]++;
        if (cycles_now > kind_worst[kind_now]) kind_worst[kind_now] = cycles_now;
        if (sync.step_ctrl[1].last_in_pic && (rsp_pending != 0 || rsp_due.size() != 0))
          fail("ready for the last macroblock before its motion writes were answered");
      end
    end
  end

  task automatic broadcast(input int mb);
    int kind, index, slot, last;
    bit [255:0] data;
    for (int i = 0; i < tb_mvp_word_count(mb); i++) begin
      while ($urandom_range(
          0, 3
      ) == 0) begin
        recbc.valid <= 1'b0;
        @(posedge clk);
      end
      tb_mvp_word(mb, i, kind, index, slot, last, data);
      recbc.valid <= 1'b1;
      recbc.kind <= bc_kind_e'(kind);
      recbc.index <= 6'(index);
      recbc.slice_slot <= 3'(slot);
      recbc.last <= last[0];
      recbc.data <= data;
      @(posedge clk);
    end
    recbc.valid <= 1'b0;
  endtask

  task automatic pulse(input bit valid, input mb_ctrl_t ctrl, input int kind);
    longint wait_start;
    // Sample ready after the edge, as ntv_bectl does
    #1;
    wait_start = cycle;
    while (!sync.mvp_ready || cycle < last_pulse + longint'(period)) begin
      wait_ready_limit(wait_start);
      @(posedge clk);
      #1;
    end
    repeat ($urandom_range(0, 2)) @(posedge clk);
    last_pulse = cycle;
    kind_now   = sync.step_valid[0] ? kind_next : 0;
    kind_next  = kind;
    sync.mvp_pulse <= 1'b1;
    @(posedge clk);
    sync.mvp_pulse <= 1'b0;
    sync.step_valid <= {sync.step_valid[BE_STEPS-2:0], valid};
    sync.step_ctrl <= {sync.step_ctrl[BE_STEPS-2:0], ctrl};
    timing = sync.step_valid[0];
    timing_cycle = cycle;
    cycles_now = 0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("pictures=%d", pictures));
    void'($value$plusargs("disrupt=%d", disrupt));
    void'($value$plusargs("period=%d", period));
    void'($value$plusargs("col_latency=%d", col_latency));
    void'($value$plusargs("col_error=%d", col_error));
    void'($value$plusargs("b_conceal=%d", b_conceal));
    void'($value$plusargs("wr_hold=%d", wr_hold));
    void'($value$plusargs("hold_first=%d", hold_first));
    void'($value$plusargs("col_hold=%d", col_hold));
    void'($value$plusargs("tail=%d", tail));
    tb_mvp_col_errors(col_error);
    tb_mvp_b_conceal(b_conceal);
    if ($value$plusargs("mbaff_direct=%d", mbaff_direct)) tb_mvp_mbaff_direct(mbaff_direct);
    if ($value$plusargs("wide=%d", wide)) tb_mvp_wide(wide);
    if ($value$plusargs("split_col=%d", split_col)) tb_mvp_split_col(split_col);
    recbc.valid = 1'b0;
    sync.pic_start = 1'b0;
    sync.mvp_pulse = 1'b0;
    sync.flush = 1'b0;
    sync.step_valid = '0;
    sync.step_ctrl = '0;
    sync.pic = '0;
    ctxtab.entry = '0;
    repeat (6) begin
      @(posedge clk);
      if (sync.mvp_ready || to_refc.valid || to_dbf.valid || motion_wr.req_valid)
        fail("a port is active in reset");
    end

    for (int p = 0; p < pictures; p++) begin
      bit [255:0] word;
      int n;
      mb_ctrl_t ctrl;
      n = tb_mvp_setup(seed, p);
      tb_mvp_pic(word);
      pic = pic_rec_t'(word);
      if (p == 0) begin
        run_base = addr_t'($urandom_range(1, 255)) << 32;
        $display(
            "mvp: run of %s pictures",
            (tb_mvp_run_kind() == 3) ? "MBAFF" : (tb_mvp_run_kind() == 2) ? "frame and field"
            : (tb_mvp_run_kind() == 1) ? "field" : "frame");
      end
      ctxtab.entry[pic.ctx].open <= 1'b1;
      ctxtab.entry[pic.ctx].dpb_base <= run_base;
      ctxtab.entry[pic.ctx].slot_bytes <= 32'(2048 * ((int'(pic.width_mbs) + 1) / 2)
                                              * ((int'(pic.height_mbs) + 1) / 2) + 4096);
      @(posedge clk);
      slot_base = ctxtab.entry[pic.ctx].dpb_base
          + addr_t'(pic.slot) * addr_t'(ctxtab.entry[pic.ctx].slot_bytes);
      exp_refc = 0;
      exp_dbf = 0;
      wr_mb = 0;
      wr_beat = 0;
      // The first picture after a reset starts in the first cycle out of reset
      sync.pic <= pic;
      sync.pic_start <= 1'b1;
      pic_closed = 1'b0;
      if (release_reset) rst_n <= 1'b1;
      release_reset = 1'b0;
      disrupted = 1'b0;
      recbc.valid <= 1'b1;
      recbc.kind  <= BC_PIC;
      recbc.index <= '0;
      recbc.data  <= word;
      @(posedge clk);
      sync.pic_start <= 1'b0;
      recbc.valid <= 1'b0;
      $display("mvp: picture %0d, %0dx%0d macroblocks, structure %0d", p, pic.width_mbs,
               pic.height_mbs, pic.structure);
      for (int i = 0; i < n + BE_STEPS; i++) begin
        ctrl = '0;
        if (i < n) begin
          bit [255:0] header;
          int slot, conceal;
          broadcast(i);
          tb_mvp_ctrl(i, header, slot, conceal);
          ctrl.rec = mb_rec_t'(header);
          ctrl.slice_slot = 3'(slot);
          ctrl.conceal = conceal_e'(conceal);
          ctrl.last_in_pic = (i == n - 1);
        end
        pulse(i < n, ctrl, (i < n) ? tb_mvp_kind(i) : 0);
        // Abandon every picture after the first halfway, by a flush or by a reset
        if (p >= 1 && disrupt != 0 && i == n / 2) begin
          // Hold the write port across the flush, from the first beat of a burst or from the
          // cycle after it, so that the burst is still open when the next picture could start
          if (wr_hold != 0 && disrupt == 1) begin
            if (hold_first != 0) hold_writes = 1'b1;
            #1;
            for (int t = 0; t < 2000; t++) begin
              if (motion_wr.req_valid && !motion_wr.req_last
                  && (hold_first != 0 || motion_wr.req_ready)) begin
                break;
              end
              @(posedge clk);
              #1;
            end
            hold_writes = 1'b1;
            @(posedge clk);
          end else if (col_hold == 1 && disrupt == 1) begin
            // Hold the read port and broadcast up to three more macroblocks, so that a co-located
            // read waits when the flush comes
            hold_reads = 1'b1;
            for (int k = i + 1; k < n && k < i + 4; k++) begin
              #1;
              if (col_rd.req_valid) break;
              broadcast(k);
              repeat (4) @(posedge clk);
            end
            @(posedge clk);
          end else if (col_hold == 2 && disrupt == 1) begin
            // Flush in the cycle after the first burst of an entry is taken, with its response in
            // flight and the port held so that the next burst waits. Broadcast up to three more
            // macroblocks to raise a read.
            bit taken;
            taken = 1'b0;
            for (int k = i + 1; k < n + 1 && k < i + 5 && !taken; k++) begin
              #1;
              for (int t = 0; t < 8 && !taken; t++) begin
                taken = col_rd.req_valid && col_rd.req_ready && (u_dut.u_col.issue_burst == '0);
                if (!taken) begin
                  @(posedge clk);
                  #1;
                end
              end
              if (!taken && k < n && k < i + 4) broadcast(k);
            end
            hold_reads = 1'b1;
            @(posedge clk);
          end else if ($urandom_range(0, 1) == 0) begin
            // Half of the time hit a motion store burst in progress
            repeat ($urandom_range(0, 40)) @(posedge clk);
          end else begin
            for (int t = 0; t < 200 && !motion_wr.req_valid; t++) @(posedge clk);
            repeat ($urandom_range(0, 1)) @(posedge clk);
          end
          disrupted = 1'b1;
          if (disrupt == 1) begin
            $display("mvp: flush after macroblock %0d", i);
            sync.flush <= 1'b1;
            sync.step_valid <= '0;
            @(posedge clk);
            sync.flush <= 1'b0;
            if (hold_writes) begin
              // ntv_mvp must keep its ready low while a beat of the open burst waits
              for (int t = 0; t < wr_hold; t++) begin
                @(posedge clk);
                #1;
                if (sync.mvp_ready)
                  fail("ready while a motion store beat of the flushed picture waits");
                if (!motion_wr.req_valid) fail("motion store burst withdrawn after the flush");
              end
              hold_writes = 1'b0;
              held_bursts++;
            end
            if (hold_reads) begin
              // A read left waiting by the flush must stay offered, with ready low, until taken
              for (int t = 0; t < ((col_hold == 1) ? 400 : 40); t++) begin
                @(posedge clk);
                #1;
                if (sync.mvp_ready && col_rd.req_valid)
                  fail("ready while a co-located read of the flushed picture waits");
                if (flush_found_read && !col_rd.req_valid)
                  fail("co-located read withdrawn after the flush");
              end
              hold_reads = 1'b0;
            end
          end else begin
            $display("mvp: reset after macroblock %0d", i);
            rst_n <= 1'b0;
            sync.step_valid <= '0;
            @(posedge clk);
            rsp_due.delete();
            rsp_pending = 0;
            repeat (4) @(posedge clk);
            if (sync.mvp_ready || to_refc.valid || to_dbf.valid || motion_wr.req_valid)
              fail("a port is active in reset");
            release_reset = 1'b1;
          end
          break;
        end
      end
      // End the picture with the last slice record again, in the next slot, with no macroblock
      // after it and the read port held, so that its early co-located read outlives the picture
      if (tail != 0 && !disrupted && !release_reset) begin
        int first_mb;
        int first_word;
        int kind, index, slot, last;
        bit [255:0] data;
        first_mb = -1;
        for (int m = 0; m < n; m++) begin
          for (int w = 0; w < tb_mvp_word_count(m); w++) begin
            tb_mvp_word(m, w, kind, index, slot, last, data);
            if (bc_kind_e'(kind) == BC_SLICE && index == 0) begin
              first_mb = m;
              first_word = w;
            end
          end
        end
        if (first_mb >= 0) begin
          hold_reads = 1'b1;
          tail_hold_left = 300;
          for (int w = first_word; w < tb_mvp_word_count(first_mb); w++) begin
            tb_mvp_word(first_mb, w, kind, index, slot, last, data);
            if (bc_kind_e'(kind) != BC_SLICE) break;
            recbc.valid <= 1'b1;
            recbc.kind <= BC_SLICE;
            recbc.index <= 6'(index);
            recbc.slice_slot <= 3'(slot + 1);
            recbc.last <= last[0];
            recbc.data <= data;
            @(posedge clk);
          end
          recbc.valid <= 1'b0;
          repeat (4) @(posedge clk);
          #1;
          if (col_rd.req_valid) tail_slices++;
        end
      end
      if (!release_reset) begin
        longint wait_start;
        wait_start = cycle;
        // Wait as ntv_bectl does before the next picture or the end of a fence
        #1;
        if (sync.mvp_ready && sync.mvp_read_pending) tail_waits++;
        while (!sync.mvp_ready || sync.mvp_read_pending) begin
          wait_ready_limit(wait_start);
          @(posedge clk);
          #1;
        end
        pic_closed = 1'b1;
      end
      // After a held burst the next picture starts as soon as ntv_mvp is ready, as ntv_bectl does
      if ((wr_hold != 0 || col_hold != 0) && disrupted && disrupt == 1) begin
        #1;
        if (motion_wr.req_valid || wr_beat[0])
          fail("ready with a motion store burst of the flushed picture open");
      end else begin
        repeat (80) @(posedge clk);
      end
      if (!disrupted && (exp_refc != n || exp_dbf != n || wr_mb != n))
        fail($sformatf(
             "picture %0d: %0d macroblocks, %0d to ntv_refc, %0d to ntv_dbf, %0d stored",
             p,
             n,
             exp_refc,
             exp_dbf,
             wr_mb
             ));
      mb_total += n;
    end

    $display("mvp: %0d macroblocks, average %0d cycles, worst %0d cycles", mb_total,
             cycles_sum / (cycles_count > 0 ? cycles_count : 1), cycles_worst);
    $display("mvp: direct macroblocks %0d, average %0d cycles, worst %0d cycles", kind_count[1],
             kind_sum[1] / (kind_count[1] > 0 ? kind_count[1] : 1), kind_worst[1]);
    $display("mvp: B_8x8 of bi-predicted 4x4 blocks %0d, average %0d cycles, worst %0d cycles",
             kind_count[2], kind_sum[2] / (kind_count[2] > 0 ? kind_count[2] : 1), kind_worst[2]);
    $display(
        "mvp: direct derivations %0d spatial, %0d temporal, %0d with co-located motion, %0d of it from a frame into a field, %0d from a field into a frame",
        direct_spatial, direct_temporal, direct_col_used, direct_frame_to_field,
        direct_field_to_frame);
    if (tail != 0) begin
      $display("mvp: trailing slices with a co-located read waiting: %0d, pictures that waited for one: %0d",
               tail_slices, tail_waits);
      if (tail_slices == 0) fail("no trailing slice raised a co-located read");
    end
    $display("mvp: early reads for the first macroblock of a slice: %0d confirmed, %0d orphaned",
             early_confirmed, early_orphaned);
    $display("mvp: port waits: %0d list table reads, %0d co-located buffer reads", list_port_waits,
             col_port_waits);
    $display("mvp: %0d co-located reads at %0d cycles latency, %0d cycles waited in step 1",
             col_reads, col_latency, col_wait);
    $display("mvp: temporal concealed macroblocks after a B slice %0d", tb_mvp_b_conceal_count());
    if (tb_mvp_run_kind() == 3)
      $display("mvp: MBAFF pairs %0d frame, %0d field, %0d split by a conceal run",
               tb_mvp_pair_count(0), tb_mvp_pair_count(1), tb_mvp_pair_count(2));
    if (split_col != 0) begin
      $display("mvp: direct macroblocks over a co-located field top and concealed bottom %0d",
               tb_mvp_split_col_count());
      if (tb_mvp_split_col_count() == 0) fail("no direct macroblock had a split co-located pair");
    end
    if (wr_hold != 0) begin
      if (hold_first != 0)
        $display("mvp: flushes with the write port held for %0d cycles from the first beat: %0d",
                 wr_hold, held_bursts);
      else
        $display("mvp: flushes with the write port held for %0d cycles from the second beat: %0d",
                 wr_hold, held_bursts);
      if (held_bursts == 0) fail("no flush found a motion store burst to hold");
    end
    if (disrupt == 1)
      $display("mvp: flushes with a co-located read waiting %0d, with a response due %0d",
               flush_read_waiting, flush_read_in_flight);
    if (col_hold == 1 && flush_read_waiting == 0) fail("no flush found a co-located read waiting");
    if (col_hold == 2 && flush_read_in_flight == 0)
      fail("no flush found a co-located response due");
    if (b_conceal != 0 && tb_mvp_b_conceal_count() == 0)
      fail("no temporal concealed macroblock followed a B slice");
    if (period != 0 && col_wait != 0)
      fail($sformatf(
           "co-located reads held step 1 for %0d cycles at a pulse period of %0d", col_wait, period
           ));
    if (errors == 0) $display("mvp: seed %0d passed", seed);
    else $display("mvp: seed %0d failed with %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #50000000;
    $display("mvp: time-out");
    $finish;
  end

endmodule
