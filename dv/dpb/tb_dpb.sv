// ntv_dpb unit testbench, fed by ntv_nal
module tb_dpb;
  import ntv_pkg::*;

  logic clk;
  logic rst_n;

  ntv_stream_if stream ();
  ntv_mem_rd_if ps_rd ();
  ntv_mem_wr_if ps_wr ();
  ntv_mem_wr_if desc_wr ();
  ntv_ctxtab_if ctxtab ();
  ntv_fe_evt_if evt ();
  ntv_bits_if bits ();
  ntv_ctxrst_if ctxrst ();
  ntv_recw_if recw ();
  ntv_slice_res_if slice_res ();
  ntv_cmpl_if cmpl ();
  ntv_picdone_if picdone ();

  ntv_nal u_nal (
      .clk(clk),
      .rst_n(rst_n),
      .stream(stream),
      .ps_rd(ps_rd),
      .ps_wr(ps_wr),
      .ctxtab(ctxtab),
      .evt(evt),
      .bits(bits),
      .ctxrst(ctxrst)
  );

  ntv_dpb u_dpb (
      .clk(clk),
      .rst_n(rst_n),
      .evt(evt),
      .recw(recw),
      .slice_res(slice_res),
      .cmpl(cmpl),
      .picdone(picdone),
      .desc_wr(desc_wr),
      .ctxtab(ctxtab),
      .ctxrst(ctxrst)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  string stim_name;
  string log_name;
  string mbs_name;
  int log_fd;
  int seed;
  int slots;

  // Contexts: 16-slot DPB of 1 MB slots
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctxtab.entry[c] = '0;
      ctxtab.entry[c].open = 1'b1;
      ctxtab.entry[c].dpb_base = addr_t'(40'h20_0000_0000 + 40'(c) * 40'h400_0000);
      ctxtab.entry[c].slots = 6'(slots);
      ctxtab.entry[c].slot_bytes = 32'h0010_0000;
      ctxtab.entry[c].ibuf_base = addr_t'(40'h10_0000_0000 + 40'(c) * 40'h100_0000);
      ctxtab.entry[c].ibuf_bytes = 32'h0100_0000;
    end
  end
  assign ctxtab.cpl_base  = '0;
  assign ctxtab.cpl_bytes = '0;
  // Context reset fence, held until the front-end units acknowledge
  int fence_at;
  int fence_ctx;
  int fences;
  bit fence_alloc;
  bit fence_end;
  int be_delay_min;
  int be_delay_max;

  // One picture report of abort_ctx is abandoned, as the back end does on its watchdog
  // (abort_timeout) or on an error response to its records, and the host fences the context: on
  // the TIMEOUT result, or abort_fence_delay cycles after the report
  int abort_ctx;
  int abort_nth;
  bit abort_timeout;
  int abort_fence_delay;
  int abort_reports;
  // Work that a context fence waits for, as ntv_host sees it: transactions taken by the memory
  // port and not yet answered, and a stream job whose beats are not all taken
  int mem_busy[NUM_CTX];
  bit stream_busy;
  int stream_ctx;
  bit bits_active;
  int bits_ctx;
  int bits_job;
  int rec_ctx_q[$];
  int rec_job_q[$];
  bit fence_error[NUM_CTX];
  bit fence_complete;
  string fence_on;
  bit fence_triggered;

  // Slice whose data is on the bits channel: the one under way, or the oldest record without data
  bit data_known;
  int data_ctx;
  int data_job;
  always_comb begin
    data_known = bits_active || rec_ctx_q.size() != 0;
    data_ctx   = bits_active ? bits_ctx : (rec_ctx_q.size() != 0 ? rec_ctx_q[0] : -1);
    data_job   = bits_active ? bits_job : (rec_job_q.size() != 0 ? rec_job_q[0] : -1);
  end

  // The stand-in macroblock decoder is done when it holds no slice of the context
  always_comb begin
    ctxrst.mbsyn_done = ctxrst.req && !(bits_active && bits_ctx == int'(ctxrst.ctx));
    foreach (rec_ctx_q[i]) begin
      if (rec_ctx_q[i] == int'(ctxrst.ctx)) ctxrst.mbsyn_done = 1'b0;
    end
  end
  assign ctxrst.be_done = ctxrst.req;
  assign fence_complete = ctxrst.req && ctxrst.nal_done && ctxrst.dpb_done && ctxrst.mbsyn_done &&
      ctxrst.be_done && mem_busy[ctxrst.ctx] == 0 && !(stream_busy && stream_ctx == int'(ctxrst.ctx));

  // Jobs that a completed fence has ended, until their number is given out again, and the context
  // of every job without a result
  bit fenced_job [int];
  int running_job[int];
  int late_work;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctxrst.req <= 1'b0;
      ctxrst.ctx <= '0;
    end else if (fence_complete) begin
      ctxrst.req <= 1'b0;
      fences++;
      fence_error[ctxrst.ctx] = 1'b0;
      foreach (started_job[key]) begin
        if (key >> 8 == int'(ctxrst.ctx)) fenced_job[key] = 1'b1;
      end
      // The fence ends every unfinished job of the context, as ntv_host does
      foreach (running_job[job]) begin
        if (running_job[job] == int'(ctxrst.ctx)) begin
          $fdisplay(log_fd, "DONE job=%0d status=%0d slices=0 bad=0 fenced=1", job, ST_ABORTED);
          running_job.delete(job);
        end
      end
      $fdisplay(log_fd, "FENCE ctx=%0d cycle=%0d", ctxrst.ctx, cycle);
    end else if (!ctxrst.req && fence_error.or() != 0) begin
      // An error response outside a fence of its context fences that context
      for (int c = 0; c < NUM_CTX; c++) begin
        if (fence_error[c] && !ctxrst.req) begin
          ctxrst.req <= 1'b1;
          ctxrst.ctx <= ctx_t'(c);
          $fdisplay(log_fd, "FENCE_ERROR ctx=%0d cycle=%0d", c, cycle);
          break;
        end
      end
    end else if (fence_on != "" && !fence_triggered && !ctxrst.req && fence_point()) begin
      fence_triggered = 1'b1;
      ctxrst.req <= 1'b1;
      ctxrst.ctx <= ctx_t'(fence_ctx);
      $fdisplay(log_fd, "FENCE_AT %s ctx=%0d cycle=%0d writer_busy=%0d", fence_on, fence_ctx,
                cycle, u_nal.u_store.wr_busy);
    end else if (fence_at > 0 && --fence_at == 0) begin
      ctxrst.req <= 1'b1;
      ctxrst.ctx <= ctx_t'(fence_ctx);
    end else if (fence_alloc && fences == 0 && !ctxrst.req && u_dpb.state.name() == "M_ALLOC" &&
                 !u_dpb.free_found && int'(u_dpb.ctx) == fence_ctx) begin
      // Fence the context while its new picture waits for a slot
      ctxrst.req <= 1'b1;
      ctxrst.ctx <= ctx_t'(fence_ctx);
      $fdisplay(log_fd, "FENCE_IN_ALLOC ctx=%0d", fence_ctx);
    end else if (fence_end && fences == 0 && !ctxrst.req && u_dpb.state.name() == "M_MARK" &&
                 int'(u_dpb.ctx) == fence_ctx) begin
      // Fence the context while its picture ends, before the descriptor write
      ctxrst.req <= 1'b1;
      ctxrst.ctx <= ctx_t'(fence_ctx);
      $fdisplay(log_fd, "FENCE_IN_END ctx=%0d", fence_ctx);
    end
  end

  // Points in ntv_nal at which a case fences fence_ctx
  function automatic bit fence_point();
    case (fence_on)
      "slice_header":
      return u_nal.state.name() == "T_SLICE" && int'(u_nal.cur_job.ctx) == fence_ctx &&
          !(u_nal.u_slice.state.name() inside {"H_IDLE", "H_EVENT", "H_VERDICT", "H_WORDS", "H_DATA", "H_DONE"}) &&
          !(stream_busy && stream_ctx == fence_ctx);
      "slice_event":
      return u_nal.slice_evt_valid && int'(u_nal.cur_job.ctx) == fence_ctx && !(evt.valid && evt.ready);
      "slice_data": return bits.valid && data_known && data_ctx == fence_ctx;
      "ahead_wait":
      return u_nal.u_ahead.pending && int'(u_nal.u_ahead.pending_ctx) == fence_ctx &&
          u_nal.u_ahead.state.name() != "A_IDLE" && int'(u_nal.u_ahead.job_ctx) != fence_ctx;
      "load_wait":
      return u_nal.u_store.ld_state.name() == "LD_WAIT" && int'(u_nal.u_store.act_ctx) == fence_ctx;
      default: return 1'b0;
    endcase
  endfunction

  // Work of a job that a completed fence ended
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.valid && fenced_job.exists(int'(evt.job.ctx) << 8 | int'(evt.job.job))) begin
        $fdisplay(log_fd, "LATE event ctx=%0d job=%0d kind=%0d", evt.job.ctx, evt.job.job,
                  evt.kind);
        late_work++;
      end
      if (ps_rd.req_valid && fenced_job.exists(
              int'(ps_rd.req_ctx) << 8 | int'(ps_rd.req_job)
          )) begin
        $fdisplay(log_fd, "LATE read ctx=%0d job=%0d addr=%0h", ps_rd.req_ctx, ps_rd.req_job,
                  ps_rd.req_addr);
        late_work++;
      end
      if (ps_wr.req_valid && fenced_job.exists(
              int'(ps_wr.req_ctx) << 8 | int'(ps_wr.req_job)
          )) begin
        $fdisplay(log_fd, "LATE write ctx=%0d job=%0d addr=%0h", ps_wr.req_ctx, ps_wr.req_job,
                  ps_wr.req_addr);
        late_work++;
      end
      if (recw.valid && fenced_job.exists(int'(recw.ctx) << 8 | int'(recw.job))) begin
        $fdisplay(log_fd, "LATE record ctx=%0d job=%0d", recw.ctx, recw.job);
        late_work++;
      end
      if (bits.valid && data_known && fenced_job.exists(data_ctx << 8 | data_job)) begin
        $fdisplay(log_fd, "LATE data ctx=%0d job=%0d", data_ctx, data_job);
        late_work++;
      end
    end
  end

  // Random backpressure, drawn away from the sampling edge
  logic lucky_a;
  logic lucky_b;
  logic lucky_c;
  always @(negedge clk) begin
    lucky_a <= ($urandom_range(0, 99) < 70);
    lucky_b <= ($urandom_range(0, 99) < 70);
    lucky_c <= ($urandom_range(0, 99) < 70);
  end

  // Parameter set memory. Reads are answered in order after rd_latency cycles. After each write
  // burst the port is held by other clients for wr_gap cycles. Writes of err_ctx between err_low and
  // err_high above its ibuf base are answered with an error.
  beat_t mem[addr_t];
  addr_t rd_queue[$];
  int rd_queue_ctx[$];
  longint rd_due[$];
  int rd_beat;
  int rd_latency;
  int wr_gap;
  int wr_gap_left;
  int err_ctx;
  longint err_low;
  longint err_high;
  int wr_rsp_ctx[$];
  int wr_rsp_job[$];
  bit wr_rsp_err[$];
  longint wr_rsp_due[$];
  int wr_latency;
  assign ps_rd.req_ready   = rst_n && (rd_queue.size() < (rd_latency > 0 ? 16 : 4)) && lucky_a;
  assign ps_wr.req_ready   = rst_n && lucky_b && wr_gap_left == 0;
  assign desc_wr.req_ready = rst_n && lucky_c;
  int desc_writes;

  // Descriptor responses, held desc_rsp_delay cycles in order, and the writes of each slot in flight
  int desc_rsp_delay;
  int desc_pair_delay;
  pic_struct_e desc_structure;
  longint cycle;
  longint desc_due[$];
  int desc_due_slot[$];
  int desc_open[int];
  int early_pics;

  always @(posedge clk) begin
    ps_rd.rsp_valid <= 1'b0;
    ps_rd.rsp_last <= 1'b0;
    ps_rd.rsp_err <= 1'b0;
    ps_wr.rsp_valid <= 1'b0;
    ps_wr.rsp_err <= 1'b0;
    desc_wr.rsp_valid <= 1'b0;
    desc_wr.rsp_err <= 1'b0;
    if (rst_n) begin
      if (ps_rd.req_valid && ps_rd.req_ready) begin
        rd_queue.push_back(ps_rd.req_addr);
        rd_queue_ctx.push_back(int'(ps_rd.req_ctx));
        rd_due.push_back(cycle + longint'(rd_latency));
        mem_busy[ps_rd.req_ctx]++;
      end
      if (rd_queue.size() != 0 && rd_due[0] <= cycle) begin
        addr_t a;
        a = rd_queue[0] + addr_t'(32 * rd_beat);
        ps_rd.rsp_valid <= 1'b1;
        ps_rd.rsp_data  <= mem.exists(a) ? mem[a] : '0;
        ps_rd.rsp_last  <= (rd_beat == 1);
        if (rd_beat == 1) begin
          rd_beat = 0;
          mem_busy[rd_queue_ctx[0]]--;
          void'(rd_queue.pop_front());
          void'(rd_queue_ctx.pop_front());
          void'(rd_due.pop_front());
        end else begin
          rd_beat = 1;
        end
      end
      if (wr_gap_left > 0) wr_gap_left--;
      if (ps_wr.req_valid && ps_wr.req_ready) begin
        mem[ps_wr.req_addr+addr_t'(ps_wr.req_last?32 : 0)] = ps_wr.req_data;
        // A write counts from its first beat
        if (!ps_wr.req_last) mem_busy[ps_wr.req_ctx]++;
        if (ps_wr.req_last) begin
          longint offset;
          offset = longint'(ps_wr.req_addr - ctxtab.entry[ps_wr.req_ctx].ibuf_base);
          wr_rsp_ctx.push_back(int'(ps_wr.req_ctx));
          wr_rsp_job.push_back(int'(ps_wr.req_job));
          wr_rsp_err.push_back(
              int'(ps_wr.req_ctx) == err_ctx && offset >= err_low && offset < err_high);
          wr_rsp_due.push_back(cycle + longint'(wr_latency));
          wr_gap_left = wr_gap;
        end
      end
      if (wr_rsp_due.size() != 0 && wr_rsp_due[0] <= cycle) begin
        ps_wr.rsp_valid <= 1'b1;
        ps_wr.rsp_err   <= wr_rsp_err[0];
        mem_busy[wr_rsp_ctx[0]]--;
        if (wr_rsp_err[0]) begin
          $fdisplay(log_fd, "WRITE_ERROR ctx=%0d job=%0d cycle=%0d", wr_rsp_ctx[0], wr_rsp_job[0],
                    cycle);
          if (fenced_job.exists(wr_rsp_ctx[0] << 8 | wr_rsp_job[0])) begin
            $fdisplay(log_fd, "LATE error ctx=%0d job=%0d", wr_rsp_ctx[0], wr_rsp_job[0]);
            late_work++;
          end
          if (!(ctxrst.req && int'(ctxrst.ctx) == wr_rsp_ctx[0])) fence_error[wr_rsp_ctx[0]] = 1'b1;
        end
        void'(wr_rsp_ctx.pop_front());
        void'(wr_rsp_job.pop_front());
        void'(wr_rsp_err.pop_front());
        void'(wr_rsp_due.pop_front());
      end
      if (desc_wr.req_valid && desc_wr.req_ready && !desc_wr.req_last) begin
        pic_desc_t d;
        addr_t offset;
        d = pic_desc_t'(desc_wr.req_data);
        offset = desc_wr.req_addr - addr_t'(40'h20_0000_0000);
        $fdisplay(log_fd, "DESC ctx=%0d slot=%0d serial=%0d poc=%0d errmb=%0d", offset >> 26,
                  (offset >> 20) & 40'h3f, d.serial, int'(d.poc), d.errmb);
        desc_structure = pic_struct_e'(d.structure);
      end
      if (desc_wr.req_valid && desc_wr.req_ready && desc_wr.req_last) begin
        addr_t offset;
        int key;
        offset = desc_wr.req_addr - addr_t'(40'h20_0000_0000);
        key = int'(((offset >> 26) << 8) | ((offset >> 20) & 40'h3f));
        desc_open[key] = desc_open.exists(key) ? desc_open[key] + 1 : 1;
        // The descriptor of a whole pair, written after its second field, may be held longer
        if (desc_structure == PS_PAIR) begin
          desc_due.push_back(cycle + longint'(desc_pair_delay));
        end else begin
          desc_due.push_back(cycle + longint'(desc_rsp_delay));
        end
        desc_due_slot.push_back(key);
        desc_writes++;
      end
      if (desc_due.size() != 0 && desc_due[0] <= cycle) begin
        desc_wr.rsp_valid <= 1'b1;
        desc_open[desc_due_slot[0]]--;
        void'(desc_due.pop_front());
        void'(desc_due_slot.pop_front());
      end
    end else begin
      rd_beat = 0;
    end
    cycle++;
  end

  // Stimulus
  typedef struct {
    job_desc_t desc;
    byte unsigned data[$];
  } job_rec_t;

  job_rec_t jobs[$];
  int slice_mbs[$];
  int slice_mbs_ctx[$];

  // DECODE buffers in memory for the lookahead reads, at varying byte offsets
  task automatic place_jobs();
    foreach (jobs[i]) begin
      addr_t base;
      base = addr_t'(40'h30_0000_0000 + 40'(i) * 40'h10_0000 + 40'((i * 13) % 64));
      jobs[i].desc.addr = base;
      foreach (jobs[i].data[b]) begin
        addr_t a;
        a = base + addr_t'(b);
        if (!mem.exists({a[39:5], 5'd0})) mem[{a[39:5], 5'd0}] = '0;
        mem[{a[39:5], 5'd0}][8*a[4:0]+:8] = jobs[i].data[b];
      end
    end
  endtask

  task automatic read_stimulus();
    int fd;
    fd = $fopen(stim_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_name);
    while (!$feof(
        fd
    )) begin
      string line;
      if ($fgets(line, fd) <= 1) continue;
      if (line.substr(0, 0) == "J") begin
        job_rec_t j;
        int k;
        int c;
        int jb;
        int t;
        int len;
        void'($sscanf(line, "J %d %d %d %d %d", k, c, jb, t, len));
        j.desc = '0;
        j.desc.kind = job_kind_e'(k);
        j.desc.ctx = ctx_t'(c);
        j.desc.job = job_t'(jb);
        j.desc.tag = tag_t'(t);
        j.desc.length = 32'(len);
        jobs.push_back(j);
      end else if (line.substr(0, 0) == "H") begin
        for (int i = 2; i + 1 < line.len(); i += 2) begin
          string hex;
          hex = line.substr(i, i + 1);
          if (hex.substr(0, 0) == "\n") break;
          jobs[$].data.push_back(byte'(hex.atohex()));
        end
      end
    end
    $fclose(fd);
    place_jobs();
    fd = $fopen(mbs_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", mbs_name);
    // A line "C ctx count" gives the count of the next slice of that context only
    while (!$feof(
        fd
    )) begin
      string line;
      int c;
      int v;
      if ($fgets(line, fd) <= 1) continue;
      if (line.substr(0, 0) == "C" && $sscanf(line, "C %d %d", c, v) == 2) begin
        slice_mbs_ctx.push_back(c);
        slice_mbs.push_back(v);
      end else if ($sscanf(line, "%d", v) == 1) begin
        slice_mbs_ctx.push_back(-1);
        slice_mbs.push_back(v);
      end
    end
    $fclose(fd);
  endtask

  logic stream_taken;
  always @(posedge clk) stream_taken <= stream.valid && stream.ready;

  task automatic send_beat(input logic is_job, input job_desc_t desc, input beat_t d, input int n,
                           input logic last);
    stream.valid = 1'b1;
    stream.is_job = is_job;
    stream.job = desc;
    stream.data = d;
    stream.bytes = 6'(n);
    stream.last = last;
    do @(negedge clk); while (!stream_taken);
    stream.valid = 1'b0;
  endtask

  // Jobs given to the stream, by context and job number
  bit started_job[int];

  task automatic drive_jobs();
    @(negedge clk);
    foreach (jobs[i]) begin
      int pos;
      int key;
      // Commands of a context under a fence wait, and so do the ones behind them
      while (ctxrst.req && int'(ctxrst.ctx) == int'(jobs[i].desc.ctx) || fence_error[jobs[i].desc.ctx]) begin
        @(negedge clk);
      end
      key = int'(jobs[i].desc.ctx) << 8 | int'(jobs[i].desc.job);
      fenced_job.delete(key);
      started_job[key] = 1'b1;
      running_job[int'(jobs[i].desc.job)] = int'(jobs[i].desc.ctx);
      stream_busy = 1'b1;
      stream_ctx = int'(jobs[i].desc.ctx);
      send_beat(1'b1, jobs[i].desc, '0, 0, 1'b0);
      pos = 0;
      while (pos < jobs[i].data.size()) begin
        int n;
        beat_t d;
        n = 32;
        if (pos + n > jobs[i].data.size()) n = jobs[i].data.size() - pos;
        d = '0;
        for (int b = 0; b < n; b++) d[8*b+:8] = jobs[i].data[pos+b];
        send_beat(1'b0, '0, d, n, pos + n == jobs[i].data.size());
        pos += n;
      end
      stream_busy = 1'b0;
    end
  endtask

  // Stand-in macroblock decoder: takes records and slice data, reports every slice as good
  assign recw.ready = rst_n && lucky_a;
  assign bits.ready = rst_n && lucky_b;
  int record_word;
  int slice_index;
  int results_queued[$];
  int result_first[$];
  ctx_t result_ctx[$];
  job_t result_job[$];
  pic_rec_t cur_pic;
  int pic_pending[$];
  ctx_t done_ctx[$];
  job_t done_job[$];
  int done_slot[$];
  int done_serial[$];
  int done_delay[$];

  always @(posedge clk) begin
    if (rst_n && recw.valid && recw.ready) begin
      if (recw.first) begin
        record_word = 0;
      end else begin
        record_word++;
      end
      $fdisplay(log_fd, "RECW ctx=%0d first=%0d data=%064h", recw.ctx, recw.first, recw.data);
      if (recw.first && recw.data[7:0] == 8'(REC_PIC)) begin
        cur_pic = pic_rec_t'(recw.data);
        $fdisplay(log_fd, "PICREC ctx=%0d slot=%0d serial=%0d poc=%0d idr=%0d", cur_pic.ctx,
                  cur_pic.slot, cur_pic.serial, int'(cur_pic.poc_top), cur_pic.idr);
      end
      if (recw.first && recw.data[7:0] == 8'(REC_SLICE)) begin
        slice_rec_t r;
        r = slice_rec_t'(recw.data);
        $fdisplay(log_fd, "SLICEREC ctx=%0d first_mb=%0d type=%0d l0=%0d l1=%0d", recw.ctx,
                  r.first_mb, r.slice_type, r.num_ref_l0, r.num_ref_l1);
        result_first.push_back(int'(r.first_mb));
        result_ctx.push_back(recw.ctx);
        result_job.push_back(recw.job);
      end
      if (!recw.first && record_word >= SLICE_LIST0_WORD && record_word < SLICE_WEIGHT0_WORD) begin
        ref_entry_t lo;
        ref_entry_t hi;
        lo = ref_entry_t'(recw.data[127:0]);
        hi = ref_entry_t'(recw.data[255:128]);
        if (lo.valid && !lo.substitute)
          $fdisplay(
              log_fd,
              "REF list=%0d idx=%0d slot=%0d poc=%0d long=%0d",
              record_word >= SLICE_LIST1_WORD,
              2 * ((record_word - 8) % 16),
              lo.slot,
              int'(lo.poc_top),
              lo.long_term
          );
        if (hi.valid && !hi.substitute)
          $fdisplay(
              log_fd,
              "REF list=%0d idx=%0d slot=%0d poc=%0d long=%0d",
              record_word >= SLICE_LIST1_WORD,
              2 * ((record_word - 8) % 16) + 1,
              hi.slot,
              int'(hi.poc_top),
              hi.long_term
          );
      end
      if (recw.first && recw.data[7:0] == 8'(REC_CONCEAL)) begin
        conceal_rec_t c;
        c = conceal_rec_t'(recw.data);
        $fdisplay(log_fd, "CONCEAL first=%0d count=%0d", c.first_mb, c.count);
      end
      if (recw.first && recw.data[7:0] == 8'(REC_END)) begin
        end_rec_t e;
        e = end_rec_t'(recw.data);
        $fdisplay(log_fd, "END errmb=%0d slices=%0d bad=%0d", e.errmb, e.slices, e.bad_slices);
        done_ctx.push_back(cur_pic.ctx);
        done_job.push_back(cur_pic.job);
        done_slot.push_back(int'(cur_pic.slot));
        done_serial.push_back(int'(cur_pic.serial));
        done_delay.push_back($urandom_range(be_delay_min, be_delay_max));
      end
    end
  end

  // Slice data must follow a slice record that has no data yet
  int records_waiting;
  always @(posedge clk) begin
    if (rst_n && recw.valid && recw.ready && recw.first && recw.data[7:0] == 8'(REC_SLICE)) begin
      records_waiting++;
      rec_ctx_q.push_back(int'(recw.ctx));
      rec_job_q.push_back(int'(recw.job));
    end
    if (rst_n && bits.valid && bits.ready && bits.first) begin
      if (records_waiting == 0) begin
        $fdisplay(log_fd, "ORPHAN data without a slice record");
      end else begin
        records_waiting--;
        bits_ctx = rec_ctx_q.pop_front();
        bits_job = rec_job_q.pop_front();
      end
    end
    if (rst_n && bits.valid && bits.ready) begin
      bits_active = !bits.last;
    end
  end

  // Slice results after the slice data is taken
  int bits_done;
  always @(posedge clk) begin
    slice_res.valid <= 1'b0;
    if (rst_n && bits.valid && bits.ready && bits.last) bits_done++;
    if (rst_n && bits_done > 0 && result_first.size() > 0 && !slice_res.valid) begin
      int pick;
      int count;
      // Take the next count in order, or the next one of the result's context
      pick = slice_index;
      for (int i = slice_index; i < slice_mbs.size(); i++) begin
        if (slice_mbs_ctx[i] < 0 || slice_mbs_ctx[i] == int'(result_ctx[0])) begin
          pick = i;
          break;
        end
      end
      count = pick < slice_mbs.size() ? slice_mbs[pick] : 0;
      if (pick < slice_mbs.size() && slice_mbs_ctx[pick] >= 0) begin
        slice_mbs.delete(pick);
        slice_mbs_ctx.delete(pick);
      end else begin
        slice_index++;
      end
      slice_res.valid <= 1'b1;
      slice_res.result.ctx <= result_ctx.pop_front();
      slice_res.result.job <= result_job.pop_front();
      // A negative count -(n + 1) reports a bad slice of n macroblocks
      slice_res.result.bad <= count < 0;
      slice_res.result.first_mb <= mb_addr_t'(result_first.pop_front());
      slice_res.result.mb_count <= 17'(count < 0 ? -count - 1 : count);
      bits_done--;
    end
  end

  // Stand-in back end: pictures finish in order after a delay
  always @(posedge clk) begin
    picdone.valid <= 1'b0;
    if (rst_n && done_delay.size() > 0) begin
      if (done_delay[0] > 0) begin
        done_delay[0] = done_delay[0] - 1;
      end else begin
        bit abort;
        abort = (int'(done_ctx[0]) == abort_ctx) && (abort_reports++ == abort_nth);
        if (abort) begin
          $fdisplay(log_fd, "ABORT ctx=%0d job=%0d timeout=%0d", done_ctx[0], done_job[0],
                    abort_timeout);
          if (!abort_timeout) begin
            fence_ctx = abort_ctx;
            fence_at  = abort_fence_delay;
          end
        end
        picdone.valid <= 1'b1;
        picdone.info.ctx <= done_ctx.pop_front();
        picdone.info.job <= done_job.pop_front();
        picdone.info.slot <= slot_t'(done_slot.pop_front());
        picdone.info.serial <= serial_t'(done_serial.pop_front());
        picdone.info.errmb <= '0;
        picdone.info.aborted <= abort;
        picdone.info.timeout <= abort && abort_timeout;
        void'(done_delay.pop_front());
      end
    end
  end

  // Stand-in host: completion writes answered after a delay
  int   pic_timer;
  logic pic_busy;
  int   dones;
  assign cmpl.pic_ready = rst_n && !pic_busy;
  assign cmpl.job_ready = rst_n && lucky_c;
  always @(posedge clk) begin
    cmpl.pic_done <= 1'b0;
    if (rst_n) begin
      if (cmpl.pic_valid && cmpl.pic_ready) begin
        $fdisplay(log_fd, "PIC ctx=%0d tag=%0d slot=%0d poc=%0d errmb=%0d", cmpl.pic.ctx,
                  cmpl.pic.tag, cmpl.pic.slot, int'(cmpl.pic.word2), cmpl.pic.word3);
        // Report a PIC entry whose slot still has a descriptor write without its response
        if (desc_open.exists((int'(cmpl.pic.ctx) << 8) | int'(cmpl.pic.slot)) &&
            desc_open[(int'(cmpl.pic.ctx) << 8) | int'(cmpl.pic.slot)] != 0) begin
          $fdisplay(log_fd, "EARLY_PIC ctx=%0d slot=%0d open=%0d", cmpl.pic.ctx, cmpl.pic.slot,
                    desc_open[(int'(cmpl.pic.ctx) << 8) | int'(cmpl.pic.slot)]);
          early_pics++;
        end
        pic_busy <= 1'b1;
        pic_timer = $urandom_range(2, 30);
      end else if (pic_busy) begin
        if (pic_timer == 0) begin
          cmpl.pic_done <= 1'b1;
          pic_busy <= 1'b0;
        end else begin
          pic_timer--;
        end
      end
      if (cmpl.job_valid && cmpl.job_ready) begin
        $fdisplay(log_fd, "DONE job=%0d status=%0d slices=%0d bad=%0d", cmpl.job, cmpl.status,
                  cmpl.slices, cmpl.bad_slices);
        dones++;
        running_job.delete(int'(cmpl.job));
        // A TIMEOUT result fences its context, as ntv_host does
        if (cmpl.status == ST_TIMEOUT && abort_ctx >= 0) begin
          fence_ctx = abort_ctx;
          fence_at  = 1;
        end
      end
    end else begin
      pic_busy <= 1'b0;
    end
  end

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("mbs=%s", mbs_name)) $fatal(1, "no +mbs");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "no +log");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 16;
    if (!$value$plusargs("fence_at=%d", fence_at)) fence_at = 0;
    if (!$value$plusargs("fence_ctx=%d", fence_ctx)) fence_ctx = 0;
    if (!$value$plusargs("be_delay_min=%d", be_delay_min)) be_delay_min = 20;
    if (!$value$plusargs("be_delay_max=%d", be_delay_max)) be_delay_max = 400;
    if (!$value$plusargs("abort_ctx=%d", abort_ctx)) abort_ctx = -1;
    if (!$value$plusargs("abort_nth=%d", abort_nth)) abort_nth = 0;
    if (!$value$plusargs("abort_fence_delay=%d", abort_fence_delay)) abort_fence_delay = 1;
    abort_timeout = $test$plusargs("abort_timeout");
    abort_reports = 0;
    if (!$value$plusargs("desc_rsp_delay=%d", desc_rsp_delay)) desc_rsp_delay = 0;
    if (!$value$plusargs("desc_pair_delay=%d", desc_pair_delay)) desc_pair_delay = desc_rsp_delay;
    cycle = 0;
    early_pics = 0;
    fence_alloc = $test$plusargs("fence_alloc");
    fence_end = $test$plusargs("fence_end");
    if (!$value$plusargs("fence_on=%s", fence_on)) fence_on = "";
    if (!$value$plusargs("rd_latency=%d", rd_latency)) rd_latency = 0;
    if (!$value$plusargs("wr_latency=%d", wr_latency)) wr_latency = 0;
    if (!$value$plusargs("wr_gap=%d", wr_gap)) wr_gap = 0;
    if (!$value$plusargs("err_ctx=%d", err_ctx)) err_ctx = -1;
    if (!$value$plusargs("err_low=%d", err_low)) err_low = 0;
    if (!$value$plusargs("err_high=%d", err_high)) err_high = 0;
    wr_gap_left = 0;
    late_work = 0;
    fence_triggered = 1'b0;
    stream_busy = 1'b0;
    bits_active = 1'b0;
    void'($urandom(seed));
    log_fd = $fopen(log_name, "w");
    read_stimulus();
    stream.valid = 1'b0;
    stream.is_job = 1'b0;
    stream.job = '0;
    stream.data = '0;
    stream.bytes = '0;
    stream.last = 1'b0;
    slice_res.valid = 1'b0;
    picdone.valid = 1'b0;
    cmpl.pic_done = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      drive_jobs();
      begin
        repeat (3000000) @(posedge clk);
        $fdisplay(log_fd, "TIMEOUT");
        $fclose(log_fd);
        $fatal(1, "time-out");
      end
      begin
        // With a fence the reset context's job in progress has no result, so wait for quiet
        if (fence_at > 0 || fences > 0 || fence_alloc || fence_end || abort_ctx >= 0 || fence_on != "" ||
            err_ctx >= 0) begin
          int quiet;
          quiet = 0;
          while (quiet < 30000) begin
            @(posedge clk);
            quiet = (evt.valid || recw.valid || bits.valid || stream.valid || done_delay.size() > 0 ||
                     pic_busy) ? 0 : quiet + 1;
          end
        end else begin
          wait (dones == jobs.size());
        end
        repeat (100) @(posedge clk);
        $fdisplay(log_fd, "FINISH descriptors=%0d late=%0d triggered=%0d", desc_writes, late_work,
                  fence_triggered);
        $fclose(log_fd);
        $finish;
      end
    join_any
  end

endmodule
