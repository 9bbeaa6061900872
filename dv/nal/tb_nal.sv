// ntv_nal unit testbench
module tb_nal;
  import ntv_pkg::*;

  logic clk;
  logic rst_n;

  ntv_stream_if stream ();
  ntv_mem_rd_if ps_rd ();
  ntv_mem_wr_if ps_wr ();
  ntv_ctxtab_if ctxtab ();
  ntv_fe_evt_if evt ();
  ntv_bits_if bits ();
  ntv_ctxrst_if ctxrst ();

  ntv_nal u_dut (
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

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Settings
  string stim_name;
  string log_name;
  int log_fd;
  int seed;
  int ready_pct;
  int random_beats;
  int header_gap;
  int max_cycles;

  // Context table: ibuf of context c at 0x1000_0000 + c * 0x0100_0000
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctxtab.entry[c] = '0;
      ctxtab.entry[c].open = 1'b1;
      ctxtab.entry[c].ibuf_base = addr_t'(40'h10_0000_0000 + 40'(c) * 40'h100_0000);
      ctxtab.entry[c].ibuf_bytes = 32'h0100_0000;
      ctxtab.entry[c].slots = 6'd16;
    end
  end
  assign ctxtab.cpl_base = '0;
  assign ctxtab.cpl_bytes = '0;
  assign ctxrst.req = 1'b0;
  assign ctxrst.ctx = '0;

  // Memory model for parameter set records
  beat_t mem[addr_t];
  addr_t rd_queue[$];
  int rd_delay[$];
  int rd_beat;
  int wr_count;
  int rd_count;

  // Random backpressure, drawn away from the sampling edge
  logic rd_lucky;
  logic wr_lucky;
  logic evt_lucky;
  logic word_lucky;
  logic bits_lucky;
  always @(negedge clk) begin
    rd_lucky   <= ($urandom_range(0, 99) < 80);
    wr_lucky   <= ($urandom_range(0, 99) < 80);
    evt_lucky  <= ($urandom_range(0, 99) < ready_pct);
    word_lucky <= ($urandom_range(0, 99) < ready_pct);
    bits_lucky <= ($urandom_range(0, 99) < ready_pct);
  end

  assign ps_rd.req_ready = rst_n && (rd_queue.size() < 8) && rd_lucky;
  assign ps_wr.req_ready = rst_n && wr_lucky;

  always @(posedge clk) begin
    ps_rd.rsp_valid <= 1'b0;
    ps_rd.rsp_last  <= 1'b0;
    ps_rd.rsp_err   <= 1'b0;
    ps_wr.rsp_valid <= 1'b0;
    ps_wr.rsp_err   <= 1'b0;
    if (rst_n) begin
      if (ps_rd.req_valid && ps_rd.req_ready) begin
        if (ps_rd.req_addr[5:0] != 6'd0) $error("unaligned parameter set read");
        rd_queue.push_back(ps_rd.req_addr);
        rd_delay.push_back($urandom_range(4, 30));
        rd_count++;
      end
      if (rd_queue.size() != 0) begin
        if (rd_delay[0] > 0) begin
          rd_delay[0] = rd_delay[0] - 1;
        end else begin
          addr_t a;
          a = rd_queue[0] + addr_t'(32 * rd_beat);
          ps_rd.rsp_valid <= 1'b1;
          ps_rd.rsp_data  <= mem.exists(a) ? mem[a] : '0;
          ps_rd.rsp_last  <= (rd_beat == 1);
          if (rd_beat == 1) begin
            rd_beat = 0;
            void'(rd_queue.pop_front());
            void'(rd_delay.pop_front());
          end else begin
            rd_beat = 1;
          end
        end
      end
      if (ps_wr.req_valid && ps_wr.req_ready) begin
        if (ps_wr.req_strb != '1) $error("partial parameter set write");
        mem[ps_wr.req_addr+addr_t'(ps_wr.req_last?32 : 0)] = ps_wr.req_data;
        if (ps_wr.req_last) begin
          ps_wr.rsp_valid <= 1'b1;
          wr_count++;
        end
      end
    end else begin
      rd_beat = 0;
    end
  end

  // Stimulus: jobs with their bytes
  typedef struct {
    job_desc_t desc;
    byte unsigned data[$];
  } job_rec_t;

  job_rec_t jobs[$];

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
    string kind;
    fd = $fopen(stim_name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_name);
    while (!$feof(
        fd
    )) begin
      int n;
      string line;
      n = $fgets(line, fd);
      if (n <= 1) continue;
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
      end else if (line.substr(0, 0) == "R") begin
        restart_index = jobs.size();
      end else if (line.substr(0, 0) == "H") begin
        for (int i = 2; i + 1 < line.len(); i += 2) begin
          string hex;
          int v;
          hex = line.substr(i, i + 1);
          if (hex == "\n" || hex.substr(0, 0) == "\n") break;
          v = hex.atohex();
          jobs[$].data.push_back(byte'(v));
        end
      end
    end
    $fclose(fd);
    place_jobs();
  endtask

  // Drive the stream on the falling edge; a beat is taken at a rising edge with ready high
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


  // Jobs first to last - 1
  task automatic drive_jobs(input int first, input int last);
    for (int i = first; i < last; i++) begin
      int pos;
      bit gap_after;
      send_beat(1'b1, jobs[i].desc, '0, 0, 1'b0);
      pos = 0;
      while (pos < jobs[i].data.size()) begin
        int n;
        beat_t d;
        n = (random_beats != 0) ? $urandom_range(1, 32) : 32;
        if (pos + n > jobs[i].data.size()) n = jobs[i].data.size() - pos;
        // End the beat after a NAL header byte and hold the next one back, so that the first
        // header field is read before its bytes arrive
        gap_after = 1'b0;
        if (header_gap != 0) begin
          for (int p = pos; p < pos + n; p++) begin
            if (p >= 3 && jobs[i].data[p-3] == 8'h00 && jobs[i].data[p-2] == 8'h00 &&
                jobs[i].data[p-1] == 8'h01) begin
              n = p - pos + 1;
              gap_after = 1'b1;
              break;
            end
          end
        end
        d = '0;
        for (int b = 0; b < n; b++) d[8*b+:8] = jobs[i].data[pos+b];
        while ($urandom_range(0, 99) >= ready_pct) @(negedge clk);
        send_beat(1'b0, '0, d, n, pos + n == jobs[i].data.size());
        pos += n;
        if (gap_after) repeat (header_gap) @(negedge clk);
      end
    end
  endtask

  // Event, word and bit sinks with random backpressure
  assign evt.ready = rst_n && evt_lucky;
  assign evt.word_ready = rst_n && word_lucky;
  assign bits.ready = rst_n && bits_lucky;
  assign evt.poc_offset_req = 1'b0;
  assign evt.poc_offset_index = '0;

  // Verdicts on good slices after a random delay; every reject_every-th good slice is rejected
  int   reject_every;
  int   good_slices;
  int   verdict_delay;
  logic verdict_due;
  logic verdict_reject;
  always @(posedge clk) begin
    evt.verdict_valid  <= 1'b0;
    evt.verdict_accept <= 1'b0;
    if (!rst_n) begin
      verdict_due <= 1'b0;
    end else if (evt.valid && evt.ready && evt.kind == FE_EVT_SLICE && !evt.bad) begin
      good_slices++;
      verdict_due <= 1'b1;
      verdict_reject <= (reject_every > 0) && (good_slices % reject_every == 0);
      verdict_delay = $urandom_range(0, 6);
    end else if (verdict_due) begin
      if (verdict_delay > 0) begin
        verdict_delay--;
      end else begin
        evt.verdict_valid <= 1'b1;
        evt.verdict_accept <= !verdict_reject;
        verdict_due <= 1'b0;
        if (verdict_reject) $fdisplay(log_fd, "REJECT");
      end
    end
  end

  int events;
  int slice_events;
  bit [7:0] data_bits[$];
  int data_count;
  bit in_data;
  string bit_text;
  int job_ends;
  int expected_ends;
  int restart_index = -1;
  int reset_at;

  function automatic string mods_text(input logic mod, input list_mod_t [MAX_LIST_MODS-1:0] mods,
                                      input int bound);
    string s;
    s = "";
    if (!mod) return "-";
    for (int i = 0; i < bound; i++) begin
      if (mods[i].idc == 2'd3) break;
      s = {s, $sformatf("%0d:%0d,", mods[i].idc, mods[i].value)};
    end
    return s;
  endfunction

  function automatic string mmco_text(input slice_ctl_t c);
    string s;
    s = "";
    if (!c.adaptive_marking) return "-";
    for (int i = 0; i < int'(c.mmco_count); i++) begin
      s = {
        s,
        $sformatf(
            "%0d:%0d:%0d:%0d:%0d,",
            c.mmcos[i].op,
            c.mmcos[i].diff_pic_nums_minus1,
            c.mmcos[i].long_term_pic_num,
            c.mmcos[i].long_term_frame_idx,
            c.mmcos[i].max_long_term_frame_idx_plus1
        )
      };
    end
    return s;
  endfunction

  always @(posedge clk) begin
    if (rst_n && evt.valid && evt.ready) begin
      events++;
      case (evt.kind)
        FE_EVT_JOB_START:
        $fdisplay(
            log_fd, "JOB_START ctx=%0d job=%0d kind=%0d", evt.job.ctx, evt.job.job, evt.job.kind
        );
        FE_EVT_JOB_END: begin
          $fdisplay(log_fd, "JOB_END ctx=%0d job=%0d", evt.job.ctx, evt.job.job);
          job_ends++;
        end
        default: begin
          slice_ctl_t c;
          slice_rec_t r;
          c = evt.slice;
          r = evt.slice_rec;
          slice_events++;
          $fdisplay(
              log_fd,
              "SLICE ctx=%0d bad=%0d usable=%0d first_mb=%0d slice_type=%0d pps_id=%0d sps_id=%0d nal_ref_idc=%0d nal_unit_type=%0d frame_num=%0d field_pic=%0d bottom_field=%0d idr_pic_id=%0d poc_lsb=%0d delta_poc_bottom=%0d delta_poc0=%0d delta_poc1=%0d num_ref_l0=%0d num_ref_l1=%0d mods_l0=%s mods_l1=%s no_output=%0d long_term_ref=%0d mmcos=%s direct_spatial=%0d cabac=%0d cabac_init_idc=%0d slice_qp=%0d disable_deblocking=%0d alpha=%0d beta=%0d luma_denom=%0d chroma_denom=%0d cqp=%0d cqp2=%0d t8x8=%0d cip=%0d wp=%0d bipred=%0d width=%0d height=%0d poc_type=%0d log2_fn=%0d log2_poc=%0d max_refs=%0d fmo=%0d d8x8=%0d profile=%0d level=%0d dpb_frames=%0d reorder=%0d crop=%0d:%0d:%0d:%0d chroma=%0d slot_bytes=%0d gaps=%0d end_valid=%0d end_mb=%0d",
              evt.job.ctx, evt.bad, c.seq.usable, r.first_mb, c.slice_type, c.pps_id, c.sps_id,
              c.nal_ref_idc, c.nal_unit_type, c.frame_num, c.field_pic, c.bottom_field,
              c.idr_pic_id, c.poc_lsb, int'(c.delta_poc_bottom), int'(c.delta_poc0),
              int'(c.delta_poc1), c.num_ref_l0, c.num_ref_l1, mods_text(c.mod_l0, c.mods_l0,
                                                                        int'(c.num_ref_l0) + 1),
              mods_text(c.mod_l1, c.mods_l1, int'(c.num_ref_l1) + 1), c.no_output_of_prior_pics,
              c.long_term_reference, mmco_text(c), r.direct_spatial, r.cabac, r.cabac_init_idc,
              r.slice_qp, r.disable_deblocking, int'(r.alpha_offset_div2),
              int'(r.beta_offset_div2), r.luma_log2_denom, r.chroma_log2_denom,
              int'(r.chroma_qp_offset), int'(r.second_chroma_qp_offset), r.transform_8x8_mode,
              r.constrained_intra, r.weighted_pred, r.weighted_bipred_idc, c.seq.width_mbs,
              c.seq.height_mbs, c.seq.poc_type, c.seq.log2_max_frame_num, c.seq.log2_max_poc_lsb,
              c.seq.max_num_ref_frames, c.seq.frame_mbs_only, c.seq.direct_8x8_inference,
              c.seq.profile_idc, c.seq.level_idc, c.seq.dpb_frames, c.seq.num_reorder_frames,
              c.seq.crop_left, c.seq.crop_right, c.seq.crop_top, c.seq.crop_bottom,
              c.seq.chroma_format, c.seq.slot_bytes_needed, c.seq.gaps_allowed, r.end_mb_valid,
              r.end_mb);
          if (evt.slice_rec.kind != REC_SLICE && !evt.bad) $error("slice record kind");
        end
      endcase
    end
    if (rst_n && evt.word_valid && evt.word_ready) begin
      $fdisplay(log_fd, "WORD %0d %064h", evt.word_index, evt.word_data);
    end
    if (rst_n && bits.valid && bits.ready) begin
      if (bits.first) begin
        bit_text = "";
        $fdisplay(log_fd, "PHASE %0d", bits.phase);
      end
      for (int i = 0; i < int'(bits.count); i++) begin
        bit_text = {bit_text, bits.data[31-i] ? "1" : "0"};
      end
      if (bits.last) begin
        $fdisplay(log_fd, "DATA %s", bit_text);
      end
    end
  end

  // Handshake checks
  property p_hold(logic v, logic r, logic [511:0] d);
    @(posedge clk) disable iff (!rst_n) v && !r |=> v && $stable(
        d
    );
  endproperty

  a_evt_hold :
  assert property (p_hold(evt.valid, evt.ready, 512'(evt.kind)));
  a_bits_hold :
  assert property (p_hold(bits.valid, bits.ready, 512'({bits.data, bits.count, bits.last})));
  a_word_hold :
  assert property (p_hold(
      evt.word_valid, evt.word_ready, 512'({evt.word_index, evt.word_data[255:0]})
  ));

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "no +log");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("random_beats=%d", random_beats)) random_beats = 1;
    if (!$value$plusargs("header_gap=%d", header_gap)) header_gap = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    log_fd = $fopen(log_name, "w");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reject_every=%d", reject_every)) reject_every = 0;
    read_stimulus();
    expected_ends = (restart_index >= 0) ? jobs.size() - restart_index : jobs.size();
    stream.valid = 1'b0;
    stream.is_job = 1'b0;
    stream.job = '0;
    stream.data = '0;
    stream.bytes = '0;
    stream.last = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (stream.ready) $error("stream ready in reset");
    @(negedge clk);
    rst_n = 1'b1;
    fork
      if (restart_index < 0) begin
        drive_jobs(0, jobs.size());
      end else begin
        // Reset in mid-traffic, then the jobs after the marker from the first cycle out of reset
        fork
          drive_jobs(0, restart_index);
          repeat (reset_at) @(negedge clk);
        join_any
        disable fork;
        stream.valid = 1'b0;
        rst_n = 1'b0;
        rd_queue.delete();
        rd_delay.delete();
        repeat (5) @(negedge clk);
        if (stream.ready) $error("stream ready in reset");
        job_ends = 0;
        $fdisplay(log_fd, "RESET");
        rst_n = 1'b1;
        drive_jobs(restart_index, jobs.size());
      end
      begin
        repeat (max_cycles) @(posedge clk);
        $fdisplay(log_fd, "TIMEOUT");
        $fclose(log_fd);
        $fatal(1, "time-out after %0d cycles", max_cycles);
      end
      begin
        wait (job_ends == expected_ends);
        repeat (200) @(posedge clk);
        $fdisplay(log_fd, "END events=%0d slices=%0d ps_writes=%0d ps_reads=%0d", events,
                  slice_events, wr_count, rd_count);
        $fclose(log_fd);
        $finish;
      end
    join_any
  end

endmodule
