// ntv_mbsyn unit testbench
module ntv_mbsyn_tb;
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;

  localparam int unsigned MAX_WORDS = 1 << 20;
  localparam logic [39:0] IBUF_BASE = 40'h10_0000_0000;
  localparam int unsigned IBUF_STRIDE = 32'h0100_0000;
  localparam longint unsigned TIMEOUT_CYCLES = 20_000_000;

  logic clk;
  logic rst_n;

  ntv_recw_if recw ();
  ntv_bits_if bits ();
  ntv_cabac_if cabac ();
  ntv_slice_res_if slice_res ();
  ntv_mem_wr_if rec_wr ();
  ntv_ring_if ring ();
  ntv_picq_if picq ();
  ntv_ctxtab_if ctxtab ();
  ntv_ctxrst_if ctxrst ();

  ntv_mbsyn u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .recw(recw),
      .bits(bits),
      .cabac(cabac),
      .slice_res(slice_res),
      .rec_wr(rec_wr),
      .ring(ring),
      .picq(picq),
      .ctxtab(ctxtab),
      .ctxrst(ctxrst)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Test settings
  string vectors;
  int unsigned ring_bytes;
  int unsigned stall_percent;
  int unsigned rsp_delay_max;
  int unsigned reader_percent;
  int unsigned ctx_id;
  int errors;
  string dump_path;
  int dump_file;
  int unsigned restart_at;
  string restart_kind;
  int fence_wait;
  longint unsigned cycle;

  // Vectors
  logic [255:0] recw_data[$];
  logic [3:0] recw_ctx[$];
  logic [3:0] recw_job[$];
  logic recw_first[$];
  logic recw_last[$];
  logic [31:0] bits_data[$];
  logic [5:0] bits_count[$];
  logic bits_first[$];
  logic [2:0] bits_phase[$];
  logic bits_last[$];
  int slice_first[NUM_CTX][$];
  int slice_bad[NUM_CTX][$];
  int slice_count[NUM_CTX][$];
  logic [255:0] ring_expect[NUM_CTX][$];
  logic [255:0] stimulus[NUM_CTX][$];
  bit [NUM_CTX-1:0] used;
  int slices_total;

  task automatic load_vectors();
    int file;
    int code;
    logic [255:0] word;
    logic [31:0] data;
    int a;
    int b;
    int c;
    int d;
    file = $fopen({vectors, "/recw.hex"}, "r");
    if (file == 0) begin
      $display("tb: cannot open %s/recw.hex", vectors);
      $fatal(1);
    end
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%d %d %d %d %h\n", a, b, c, d, word);
      if (code == 5) begin
        recw_ctx.push_back(4'(a));
        recw_job.push_back(4'(b));
        recw_first.push_back(c != 0);
        recw_last.push_back(d != 0);
        recw_data.push_back(word);
        stimulus[a].push_back(word);
        used[a] = 1'b1;
      end
    end
    $fclose(file);
    file = $fopen({vectors, "/bits.hex"}, "r");
    if (file == 0) begin
      $display("tb: cannot open %s/bits.hex", vectors);
      $fatal(1);
    end
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%d %d %d %d %h\n", a, b, c, d, data);
      if (code == 5) begin
        bits_count.push_back(6'(a));
        bits_first.push_back(b != 0);
        bits_phase.push_back(3'(c));
        bits_last.push_back(d != 0);
        bits_data.push_back(data);
      end
    end
    $fclose(file);
    file = $fopen({vectors, "/slices.txt"}, "r");
    if (file == 0) begin
      $display("tb: cannot open %s/slices.txt", vectors);
      $fatal(1);
    end
    while (!$feof(
        file
    )) begin
      code = $fscanf(file, "%d %d %d %d\n", d, a, b, c);
      if (code == 4) begin
        slice_first[d].push_back(a);
        slice_bad[d].push_back(b);
        slice_count[d].push_back(c);
        slices_total++;
      end
    end
    $fclose(file);
    file = $fopen({vectors, "/ring.hex"}, "r");
    if (file != 0) begin
      while (!$feof(
          file
      )) begin
        code = $fscanf(file, "%d %h\n", d, word);
        if (code == 2) begin
          ring_expect[d].push_back(word);
        end
      end
      $fclose(file);
    end
    $display("tb: %0d record words, %0d data words, %0d slices, contexts %b", recw_data.size(),
             bits_data.size(), slices_total, used);
  endtask

  // Cancel a slice by a fence after it starts and before its first data word arrives. The data of
  // that slice then follows, and every word of it must be taken; the whole stream is decoded
  // again from the start afterwards.
  task automatic fence_first();
    int slice;
    int first_index;
    int last_index;
    int waited;
    int seen;
    if (!$value$plusargs("fence_slice=%d", slice)) slice = 1;
    first_index = -1;
    seen = 0;
    foreach (bits_first[index]) begin
      if (bits_first[index] && (first_index < 0)) begin
        if (seen == slice) first_index = index;
        seen++;
      end
    end
    if (first_index < 0) begin
      $display("tb: ERROR the stream has no slice %0d", slice);
      errors++;
      return;
    end
    last_index = first_index;
    while (!bits_last[last_index] && (last_index + 1 < bits_data.size())) last_index++;
    $display("tb: holding data word %0d, the first of slice %0d (words %0d to %0d)", first_index,
             slice, first_index, last_index);
    bits_limit = first_index;

    // Wait until the slice has started and its reader waits for the first word
    waited = 0;
    while (!((bits_index == first_index) && !bits.valid && u_dut.decoder_busy &&
             (u_dut.u_bitrd.state == 1)) && (waited < 200000)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) begin
      $display("tb: ERROR slice %0d never started", slice);
      errors++;
      bits_limit = 32'h7fff_ffff;
      return;
    end
    $display("tb: context reset fence at cycle %0d, before the first data word", cycle);
    fencing = 1'b1;
    fence_bits = 1'b1;
    fence_req <= 1'b1;

    // Send the slice's data once the cancel has reached the bit reader
    waited = 0;
    while (u_dut.decoder_busy && (waited < 1000)) begin
      @(posedge clk);
      waited++;
    end
    $display("tb: slice cancelled at cycle %0d, sending its %0d data words", cycle,
             last_index + 1 - first_index);
    bits_limit = last_index + 1;
    waited = 0;
    while (!(ctxrst.mbsyn_done && (bits_index == last_index + 1) && !bits.valid) &&
           (waited < 20000)) begin
      @(posedge clk);
      waited++;
    end
    if (!ctxrst.mbsyn_done) begin
      $display("tb: ERROR no fence acknowledge within %0d cycles", waited);
      errors++;
    end
    if (bits_index != last_index + 1) begin
      $display("tb: ERROR %0d of the %0d data words of the cancelled slice were taken",
               bits_index - first_index, last_index + 1 - first_index);
      errors++;
    end else begin
      $display(
          "tb: every data word of the cancelled slice taken, fence acknowledged after %0d cycles",
          waited);
    end
    @(posedge clk);
    fence_req <= 1'b0;
    fencing = 1'b0;
    fence_bits = 1'b0;
    bits_limit = 32'h7fff_ffff;
    tb_clear = 1'b1;
    @(posedge clk);
    tb_clear = 1'b0;
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Context table: every context open with its own buffer
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctxtab.entry[ctx].open = 1'b1;
      ctxtab.entry[ctx].dpb_base = '0;
      ctxtab.entry[ctx].slots = 6'd8;
      ctxtab.entry[ctx].slot_bytes = '0;
      ctxtab.entry[ctx].ibuf_base = IBUF_BASE + 40'(ctx) * 40'(IBUF_STRIDE);
      ctxtab.entry[ctx].ibuf_bytes = IBUF_RING_OFFSET + ring_bytes;
    end
    ctxtab.cpl_base  = '0;
    ctxtab.cpl_bytes = '0;
  end

  // CABAC engine
  ntv_cabac u_cabac (
      .clk  (clk),
      .rst_n(rst_n),
      .cabac(cabac)
  );

  // Context reset fence driven by the test sequence
  logic fence_req;
  logic fencing;
  logic fence_bits;
  int   bits_limit;
  logic tb_clear;
  assign ctxrst.req = fence_req;
  assign ctxrst.ctx = 4'(ctx_id);
  assign ctxrst.nal_done = 1'b0;
  assign ctxrst.dpb_done = 1'b0;
  assign ctxrst.be_done = 1'b0;

  // Record and slice data sources with random gaps
  int recw_index;
  int bits_index;

  always @(posedge clk) begin
    int next_recw;
    int next_bits;
    bit sending;
    next_recw = recw_index + (recw.valid ? 1 : 0);
    next_bits = bits_index + (bits.valid ? 1 : 0);
    if (!rst_n || tb_clear) begin
      recw.valid <= 1'b0;
      bits.valid <= 1'b0;
      recw_index <= 0;
      bits_index <= 0;
    end else if (fencing && !fence_bits) begin
      recw.valid <= 1'b0;
      bits.valid <= 1'b0;
    end else begin
      // A fence that keeps the data flowing stops the records only, as the front end goes on
      // sending the data of a slice it has started
      if (fencing) begin
        recw.valid <= 1'b0;
      end else if (!recw.valid || recw.ready) begin
        if (recw.valid) begin
          recw_index <= recw_index + 1;
        end
        if ((next_recw < recw_data.size()) && !chance(stall_percent)) begin
          recw.valid <= 1'b1;
          recw.ctx   <= recw_ctx[next_recw];
          recw.job   <= recw_job[next_recw];
          recw.first <= recw_first[next_recw];
          recw.last  <= recw_last[next_recw];
          recw.data  <= recw_data[next_recw];
        end else begin
          recw.valid <= 1'b0;
        end
      end
      if (!bits.valid || bits.ready) begin
        if (bits.valid) begin
          bits_index <= bits_index + 1;
        end
        sending = (next_bits < bits_data.size()) && (next_bits < bits_limit);
        if (sending && !chance(stall_percent)) begin
          bits.valid <= 1'b1;
          bits.data  <= bits_data[next_bits];
          bits.count <= bits_count[next_bits];
          bits.first <= bits_first[next_bits];
          bits.phase <= bits_phase[next_bits];
          bits.last  <= bits_last[next_bits];
        end else begin
          bits.valid <= 1'b0;
        end
      end
    end
  end

  // Memory: the ring of the context under test, responses in order after a random delay
  logic [7:0] ring_mem[longint];
  longint unsigned rsp_due[$];
  logic beat_one;
  logic [39:0] burst_addr;
  logic [31:0] ring_offset;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wr.req_ready <= 1'b0;
      rec_wr.rsp_valid <= 1'b0;
      rec_wr.rsp_err <= 1'b0;
      beat_one <= 1'b0;
      rsp_due.delete();
    end else begin
      rec_wr.req_ready <= !chance(stall_percent);
      rec_wr.rsp_valid <= 1'b0;
      if ((rsp_due.size() != 0) && (rsp_due[0] <= cycle)) begin
        void'(rsp_due.pop_front());
        rec_wr.rsp_valid <= 1'b1;
      end
      if (rec_wr.req_valid && rec_wr.req_ready) begin
        if (beat_one && (rec_wr.req_addr != burst_addr)) begin
          $display("tb: ERROR burst address changed between beats");
          errors++;
        end
        if (rec_wr.req_last != beat_one) begin
          $display("tb: ERROR req_last on beat %0d", beat_one);
          errors++;
        end
        if ((rec_wr.req_addr[5:0] != '0) || !used[rec_wr.req_ctx] ||
            (rec_wr.req_addr < IBUF_BASE + 40'(rec_wr.req_ctx) * 40'(IBUF_STRIDE) + 40'(IBUF_RING_OFFSET)) ||
            (rec_wr.req_addr + 40'd64 > IBUF_BASE + 40'(rec_wr.req_ctx) * 40'(IBUF_STRIDE) +
             40'(IBUF_RING_OFFSET) + 40'(ring_bytes))) begin
          $display("tb: ERROR write outside the ring: addr %h ctx %0d", rec_wr.req_addr,
                   rec_wr.req_ctx);
          errors++;
        end else begin
          ring_offset = 32'(rec_wr.req_addr - IBUF_BASE - 40'(rec_wr.req_ctx) * 40'(IBUF_STRIDE) -
                            40'(IBUF_RING_OFFSET)) + (beat_one ? 32'd32 : 32'd0);
          for (int lane = 0; lane < 32; lane++) begin
            if (rec_wr.req_strb[lane]) begin
              ring_mem[{28'(rec_wr.req_ctx), ring_offset+32'(lane)}] = rec_wr.req_data[lane*8+:8];
            end
          end
        end
        burst_addr <= rec_wr.req_addr;
        beat_one   <= !beat_one;
        if (beat_one) begin
          rsp_due.push_back(cycle + longint'($urandom_range(rsp_delay_max)));
        end
      end
    end
  end

  // Back end reader: consume each context's published words at random
  logic [255:0] ring_log[NUM_CTX] [$];
  logic [ 31:0] read_ptr[NUM_CTX];

  always @(posedge clk) begin
    logic [255:0] word;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!rst_n || tb_clear) begin
        read_ptr[ctx] <= '0;
        ring_log[ctx].delete();
      end else if (!(fencing && (ctx == int'(ctx_id))) && (ring.wr_ptr[ctx] != read_ptr[ctx]) &&
                   chance(
              reader_percent
          )) begin
        for (int lane = 0; lane < 32; lane++) begin
          word[lane*8+:8] = ring_mem[{28'(ctx), read_ptr[ctx]+32'(lane)}];
        end
        ring_log[ctx].push_back(word);
        read_ptr[ctx] <= (read_ptr[ctx] + 32'd32 >= ring_bytes) ? '0 : (read_ptr[ctx] + 32'd32);
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ring.rd_ptr[ctx] = read_ptr[ctx];
    end
  end

  // Every context has caught up with its writer
  function automatic bit drained();
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ring.wr_ptr[ctx] != read_ptr[ctx]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Slice outcomes and picture queue entries, in order per context
  int results;
  int ctx_results[NUM_CTX];
  logic [31:0] picq_offsets[NUM_CTX][$];

  always @(posedge clk) begin
    int ctx;
    int index;
    if (!rst_n || tb_clear) begin
      slice_res.ready <= 1'b0;
      picq.ready <= 1'b0;
      results <= 0;
      for (int clear_ctx = 0; clear_ctx < NUM_CTX; clear_ctx++) begin
        ctx_results[clear_ctx] = 0;
        picq_offsets[clear_ctx].delete();
      end
    end else begin
      slice_res.ready <= !chance(stall_percent);
      picq.ready <= !chance(stall_percent);
      if (slice_res.valid && slice_res.ready) begin
        ctx   = int'(slice_res.result.ctx);
        index = ctx_results[ctx];
        if (index >= slice_first[ctx].size()) begin
          $display("tb: ERROR slice outcome %0d of context %0d beyond its %0d slices", index, ctx,
                   slice_first[ctx].size());
          errors++;
        end else if ((int'(slice_res.result.first_mb) != slice_first[ctx][index]) ||
                     ((slice_bad[ctx][index] >= 0) &&
                      (int'(slice_res.result.bad) != slice_bad[ctx][index])) ||
                     (int'(slice_res.result.mb_count) != slice_count[ctx][index])) begin
          $display(
              "tb: ERROR context %0d slice %0d: first_mb %0d bad %0d count %0d, expected %0d %0d %0d",
              ctx, index, slice_res.result.first_mb, slice_res.result.bad,
              slice_res.result.mb_count, slice_first[ctx][index], slice_bad[ctx][index],
              slice_count[ctx][index]);
          errors++;
        end
        ctx_results[ctx] = index + 1;
        results <= results + 1;
      end
      if (picq.valid && picq.ready) begin
        picq_offsets[picq.entry.ctx].push_back(picq.entry.ring_offset);
        if (!used[picq.entry.ctx]) begin
          $display("tb: ERROR picture queue entry for context %0d", picq.entry.ctx);
          errors++;
        end
      end
    end
  end

  longint unsigned run_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    run_cycles <= (rst_n && !tb_clear) ? run_cycles + 1 : 0;
  end

  // Optional trace of the macroblock layer steps
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n && (u_dut.u_mbctl.consume != '0)) begin
      $display(
          "trace: %0d mb %0d state %s consume %0d window %h step %0d list %0d comp %0d sub %0d",
          cycle, u_dut.u_mbctl.mb_addr, u_dut.u_mbctl.state.name(), u_dut.u_mbctl.consume,
          u_dut.u_mbctl.window[63:32], u_dut.u_mbctl.step, u_dut.u_mbctl.list_index,
          u_dut.u_mbctl.component, u_dut.u_mbctl.sub_index);
    end
  end

  // Optional profile of where the macroblock layer spends its cycles
  bit profile;
  longint unsigned state_cycles[string];
  longint unsigned starved_cycles;
  initial profile = $test$plusargs("profile");

  // CABAC residual syntax: coded_block_flag decisions and RESIDUAL requests, bins and cycles
  longint unsigned residual_cycles;
  longint unsigned residual_bins;
  logic residual_busy;

  assign residual_busy = u_dut.u_mbctl.cabac_mode && (u_dut.u_mbctl.u_cabac.pos_q.kind == EL_BLOCK) &&
      (u_dut.u_mbctl.u_cabac.state != 0);

  always @(posedge clk) begin
    if (profile && rst_n && residual_busy) begin
      residual_cycles += 1;
      residual_bins += longint'(u_cabac.u_core.bins_now);
    end
  end

  // Count the CABAC elements chained after each kind of element, by the kind chained
  longint unsigned chained[string];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_mbctl.u_cabac.follow_taken) begin
      chained[{u_dut.u_mbctl.u_cabac.pos_q.kind.name(), " to ",
               u_dut.u_mbctl.u_cabac.taken.adv.next.kind.name()}] += 1;
    end
    if (rst_n && u_dut.u_mbctl.u_cabac.mode_pending) begin
      chained["EL_PRED_MODE to EL_PRED_MODE in one request"] += 1;
    end
    if (rst_n && u_dut.u_mbctl.u_cabac.ahead_taken) begin
      chained[u_dut.u_mbctl.u_cabac.coef_chain ? "coded block to next block" :
              "empty block to next block"] += 1;
    end
  end

  // Cycles and committed macroblocks per slice type, counted while a slice is decoded
  longint unsigned type_cycles[3];
  longint unsigned type_residual_cycles[3];
  longint unsigned type_mbs[3];

  always @(posedge clk) begin
    if (profile && rst_n && (u_dut.u_mbctl.state != M_IDLE)) begin
      type_cycles[int'(u_dut.u_mbctl.slice_type)] += 1;
      if (residual_busy) begin
        type_residual_cycles[int'(u_dut.u_mbctl.slice_type)] += 1;
      end
      if (u_dut.u_mbctl.commit) begin
        type_mbs[int'(u_dut.u_mbctl.slice_type)] += 1;
      end
    end
  end

  always @(posedge clk) begin
    if (profile && rst_n) begin
      state_cycles[u_dut.u_mbctl.state.name()] += 1;
      state_cycles[{"block ", u_dut.u_mbctl.u_rsdctl.u_resid.state.name()}] += 1;
      if ((u_dut.u_mbctl.state != M_IDLE) && !u_dut.u_mbctl.bits_ok) begin
        starved_cycles += 1;
      end
    end
  end

  // Compare the ring contents the reader saw, one context at a time
  task automatic check_ring(int ctx);
    int position;
    int pic_index;
    int mb_records;
    int expected_mbs;
    int stimulus_index;
    logic [255:0] word;
    position = 0;
    pic_index = 0;
    mb_records = 0;
    stimulus_index = 0;
    if (ring_log[ctx].size() != ring_expect[ctx].size()) begin
      $display("tb: ERROR context %0d: %0d ring words written, %0d expected", ctx,
               ring_log[ctx].size(), ring_expect[ctx].size());
      errors++;
    end
    for (
        int index = 0; index < ring_log[ctx].size() && index < ring_expect[ctx].size(); index++
    ) begin
      if (ring_log[ctx][index] != ring_expect[ctx][index]) begin
        if (errors < 20) begin
          $display("tb: ERROR context %0d ring word %0d\n  got      %h\n  expected %h", ctx, index,
                   ring_log[ctx][index], ring_expect[ctx][index]);
        end
        errors++;
      end
    end

    // Walk the records: picture offsets, pass-through records, macroblock records
    while (position < ring_log[ctx].size()) begin
      word = ring_log[ctx][position];
      if ((word[15:8] == 8'd0) || (position + int'(word[15:8]) > ring_log[ctx].size())) begin
        $display("tb: ERROR bad record header at ring word %0d: %h", position, word);
        errors++;
        break;
      end
      if (word[7:0] == 8'(REC_PIC)) begin
        if ((pic_index >= picq_offsets[ctx].size()) ||
            (picq_offsets[ctx][pic_index] != 32'((longint'(position) * 32) % longint'(ring_bytes)))) begin
          $display("tb: ERROR picture record %0d at ring word %0d has no matching queue entry",
                   pic_index, position);
          errors++;
        end
        pic_index++;
      end
      if (word[7:0] == 8'(REC_MB)) begin
        mb_records++;
      end else begin
        for (int index = 0; index < int'(word[15:8]); index++) begin
          if ((stimulus_index >= stimulus[ctx].size()) ||
              (ring_log[ctx][position+index] != stimulus[ctx][stimulus_index])) begin
            $display("tb: ERROR record word %0d at ring word %0d differs from the record fed",
                     stimulus_index, position + index);
            errors++;
          end
          stimulus_index++;
        end
      end
      position += int'(word[15:8]);
    end
    if (stimulus_index != stimulus[ctx].size()) begin
      $display("tb: ERROR %0d of %0d record words reached the ring", stimulus_index,
               stimulus[ctx].size());
      errors++;
    end
    if (pic_index != picq_offsets[ctx].size()) begin
      $display("tb: ERROR %0d picture queue entries for %0d picture records",
               picq_offsets[ctx].size(), pic_index);
      errors++;
    end
    expected_mbs = 0;
    foreach (slice_count[ctx][index]) expected_mbs += slice_count[ctx][index];
    if (mb_records != expected_mbs) begin
      $display("tb: ERROR %0d macroblock records, %0d expected", mb_records, expected_mbs);
      errors++;
    end
    $display("tb: context %0d: %0d ring words, %0d macroblock records, %0d pictures", ctx,
             ring_log[ctx].size(), mb_records, pic_index);
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("tb: +vectors=DIR is required");
      $fatal(1);
    end
    if (!$value$plusargs("ring_bytes=%d", ring_bytes)) ring_bytes = 32'h0010_0000;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("rsp_delay=%d", rsp_delay_max)) rsp_delay_max = 40;
    if (!$value$plusargs("reader=%d", reader_percent)) reader_percent = 60;
    if (!$value$plusargs("ctx=%d", ctx_id)) ctx_id = 0;
    if (!$value$plusargs("restart_at=%d", restart_at)) restart_at = 0;
    if (!$value$plusargs("restart=%s", restart_kind)) restart_kind = "fence";
    errors = 0;
    cycle = 0;
    fence_req = 1'b0;
    fencing = 1'b0;
    fence_bits = 1'b0;
    bits_limit = 32'h7fff_ffff;
    tb_clear = 1'b0;
    load_vectors();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Stop the run in mid-traffic, then decode everything again from the start. Drive the reset
    // and the fence with nonblocking assignments so that the design sees them one edge later.
    if (restart_kind == "fence_first") begin
      fence_first();
    end else if (restart_at != 0) begin
      repeat (restart_at) @(posedge clk);
      if (restart_kind == "reset") begin
        $display("tb: reset at cycle %0d", cycle);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end else begin
        $display("tb: context reset fence at cycle %0d", cycle);
        fencing = 1'b1;
        fence_req <= 1'b1;
        fence_wait = 0;
        while (!ctxrst.mbsyn_done && (fence_wait < 100000)) begin
          @(posedge clk);
          fence_wait++;
        end
        if (!ctxrst.mbsyn_done) begin
          $display("tb: ERROR no fence acknowledge within %0d cycles", fence_wait);
          errors++;
        end
        @(posedge clk);
        if (ring.wr_ptr[ctx_id] != '0) begin
          $display("tb: ERROR write pointer %0d after the fence", ring.wr_ptr[ctx_id]);
          errors++;
        end
        $display("tb: fence acknowledged after %0d cycles", fence_wait);
        fence_req <= 1'b0;
        fencing  = 1'b0;
        tb_clear = 1'b1;
        @(posedge clk);
        tb_clear = 1'b0;
      end
    end

    // Run until every slice has its outcome and the reader has caught up
    while (!((results == slices_total) && (recw_index == recw_data.size()) &&
             (bits_index == bits_data.size()) && drained() &&
             (rsp_due.size() == 0) && !rec_wr.req_valid && (run_cycles > 100)) && (cycle < TIMEOUT_CYCLES)) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (cycle >= TIMEOUT_CYCLES) begin
      $display(
          "tb: ERROR time-out: %0d of %0d outcomes, %0d of %0d record words, %0d of %0d data words",
          results, slices_total, recw_index, recw_data.size(), bits_index, bits_data.size());
      errors++;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (used[ctx]) check_ring(ctx);
    end
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_file = $fopen(dump_path, "w");
      foreach (ring_log[ctx_id][index]) $fwrite(dump_file, "%h\n", ring_log[ctx_id][index]);
      $fclose(dump_file);
    end
    if (profile) begin
      foreach (state_cycles[name]) $display("profile: %s %0d", name, state_cycles[name]);
      $display("profile: waiting for bits %0d", starved_cycles);
      $display("profile: CABAC residual bins %0d in %0d cycles", residual_bins, residual_cycles);
      for (int kind = 0; kind < 3; kind++) begin
        $display("profile: slice type %0d macroblocks %0d cycles %0d residual %0d", kind,
                 type_mbs[kind], type_cycles[kind], type_residual_cycles[kind]);
      end
    end
    foreach (chained[name]) $display("tb: chained %s %0d", name, chained[name]);
    $display("tb: %0d cycles", cycle);
    if (errors == 0) begin
      $display("tb: PASS");
    end else begin
      $display("tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
