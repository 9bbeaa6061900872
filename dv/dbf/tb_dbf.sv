// ntv_dbf testbench
module tb_dbf;
  import ntv_pkg::*;

  // Reference model
  import "DPI-C" function void ntv_deblock_edge(
    input int chroma,
    input int bs[16],
    input int n,
    input int qp_p,
    input int qp_q,
    input int offset_a,
    input int offset_b,
    inout int s[128]
  );
  import "DPI-C" function int ntv_chroma_qp(
    input int qp_y,
    input int offset
  );

  localparam int DBF_STEP = 6;
  localparam int MAX_W = 64;
  localparam int MAX_H = 6;
  localparam int MAX_MBS = MAX_W * MAX_H;
  localparam logic [39:0] DPB_BASE = 40'h10_0000_0000;
  localparam int SLOT_BYTES = 'h80000;

  // Case settings
  int   seed;
  int   num_pics;
  int   mono_percent;
  int   mbaff_percent;
  int   max_width;
  int   fixed_width;
  int   field_percent;
  int   ready_percent;
  int   force_disable;
  int   flush_pic;
  int   hold_flush;  // cycles the write port holds a burst offered at the flush
  bit   hold_port = 1'b0;
  bit   held_open = 1'b0;  // the held burst has not been taken yet
  logic [39:0] held_burst_addr;
  int   held_flushes = 0;
  int   reset_pic;
  int   start_flush_pic;
  bit   idle_flush;
  int   flush_cycle;
  int   pair_mix;

  logic clk;
  logic rst_n;

  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_mbbuf_if #(
      .DATA_W(128),
      .ADDR_W(5)
  ) recon ();
  ntv_motion_if motion ();
  ntv_mem_wr_if pix_wr ();
  ntv_picdone_if picdone ();
  ntv_ctxtab_if ctxtab ();

  ntv_dbf dut (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync.dbf),
      .recbc(recbc.sink),
      .recon(recon.consumer),
      .motion(motion.sink),
      .pix_wr(pix_wr.client),
      .picdone(picdone.source),
      .ctxtab(ctxtab.user)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Picture under test; an MBAFF frame numbers its macroblocks in pairs
  int width;
  int height;
  bit monochrome;
  bit frame_order;
  bit mbaff;
  int structure;
  int luma[MAX_H*16][MAX_W*16];
  int chroma[2][MAX_H*8][MAX_W*8];
  int recon_luma[MAX_H*16][MAX_W*16];
  int recon_chroma[2][MAX_H*8][MAX_W*8];
  mb_ctrl_t ctrls[MAX_MBS];
  mb_motion_t motions[MAX_MBS];
  int mb_slice[MAX_MBS];
  int num_slices;
  int slice_start[MAX_MBS];
  int slice_slot[MAX_MBS];
  int serials[MAX_MBS][2][32];
  int parities[MAX_MBS][2][32];
  int slice_disable[MAX_MBS];
  int slice_alpha[MAX_MBS];
  int slice_beta[MAX_MBS];
  int slice_cb[MAX_MBS];
  int slice_cr[MAX_MBS];
  int pic_slot;
  logic [39:0] slot_base;

  // Pairs of mixed concealment: field top, frame top, both concealed, concealed top over field
  // and over frame bottom
  int mix_count[5];
  int unwritten_lines;

  // Memory image of the slot, and the expected one
  logic [7:0] memory[logic [39:0]];
  logic [7:0] expected[logic [39:0]];
  int errors;
  int write_errors;
  int cycle;
  int step_id[DBF_STEP+1];
  int expect_bank;
  int pending_rsp[$];
  int bursts;
  int picdone_seen;
  pic_done_t picdone_info;
  int pic_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  // Busy cycles of ntv_dbf per macroblock, from its pulse to its ready
  int   pulse_cycle;
  int   busy_sum;
  int   busy_max;
  int   busy_count;
  int   pair_sum;
  int   pair_count;
  logic ready_prev;
  logic counting;
  logic last_in_step;
  int   drain_max;
  always @(posedge clk) begin
    ready_prev <= sync.dbf_ready;
    if (sync.dbf_pulse && sync.step_valid[DBF_STEP-1]) begin
      pulse_cycle <= cycle;
      counting <= 1'b1;
      last_in_step <= sync.step_ctrl[DBF_STEP-1].last_in_pic;
    end else if (counting && sync.dbf_ready === 1'b1 && ready_prev !== 1'b1) begin
      counting <= 1'b0;
      if (last_in_step) begin
        if (cycle - pulse_cycle > drain_max) drain_max <= cycle - pulse_cycle;
      end else begin
        busy_sum   <= busy_sum + cycle - pulse_cycle;
        busy_count <= busy_count + 1;
        if (mbaff) begin
          pair_sum   <= pair_sum + cycle - pulse_cycle;
          pair_count <= pair_count + 1;
        end
        if (cycle - pulse_cycle > busy_max) busy_max <= cycle - pulse_cycle;
      end
    end
  end

  // Memory model: random ready, responses in order after a delay. Every
  // byte is written once per picture and must already hold its final value.
  logic beat;
  always @(posedge clk) begin
    if (!rst_n) begin
      pix_wr.req_ready <= 1'b0;
      pix_wr.rsp_valid <= 1'b0;
      beat <= 1'b0;
      pending_rsp.delete();
    end else begin
      if (pix_wr.req_valid && pix_wr.req_ready && !beat && flush_cycle >= 0 && cycle > flush_cycle + 1) begin
        if (held_open && pix_wr.req_addr == held_burst_addr) begin
          held_open = 1'b0;
        end else begin
          $display("ERROR: new burst at %h after the flush", pix_wr.req_addr);
          errors++;
        end
      end
      pix_wr.req_ready <= !hold_port && ($urandom_range(0, 99) < ready_percent);
      if (pix_wr.req_valid && pix_wr.req_ready) begin
        logic [39:0] base;
        base = pix_wr.req_addr + (beat ? 40'd32 : 40'd0);
        if (pix_wr.req_addr[5:0] != 6'd0) begin
          $display("ERROR: unaligned burst address %h", pix_wr.req_addr);
          errors++;
        end
        if (pix_wr.req_addr < slot_base || pix_wr.req_addr + 64 > slot_base + SLOT_BYTES) begin
          $display("ERROR: write at %h outside the slot", pix_wr.req_addr);
          errors++;
        end
        if (pix_wr.req_last !== beat) begin
          $display("ERROR: last on beat %0d", beat);
          errors++;
        end
        for (int b = 0; b < 32; b++) begin
          if (pix_wr.req_strb[b]) begin
            logic [39:0] a;
            a = base + 40'(b);
            if (memory.exists(a)) begin
              if (write_errors < 8) $display("ERROR: byte at %h written twice", a);
              write_errors++;
            end
            memory[a] = pix_wr.req_data[b*8+:8];
            if (!expected.exists(a) || expected[a] !== pix_wr.req_data[b*8+:8]) begin
              if (write_errors < 8) begin
                $display("ERROR: write of %h at %h, expected %h", pix_wr.req_data[b*8+:8], a,
                         expected.exists(a) ? expected[a] : 8'hxx);
              end
              write_errors++;
            end
          end
        end
        beat <= !beat;
        if (beat) begin
          pending_rsp.push_back(cycle + $urandom_range(2, 40));
          bursts++;
        end
      end
      pix_wr.rsp_valid <= 1'b0;
      if (pending_rsp.size() > 0 && pending_rsp[0] <= cycle) begin
        void'(pending_rsp.pop_front());
        pix_wr.rsp_valid <= 1'b1;
      end
    end
  end
  assign pix_wr.rsp_err = 1'b0;

  always @(posedge clk) begin
    if (rst_n && picdone.valid) begin
      picdone_seen++;
      picdone_info = picdone.info;
      if (pending_rsp.size() != 0) begin
        $display("ERROR: picture done with %0d responses outstanding", pending_rsp.size());
        errors++;
      end
    end
  end

  // Position of a macroblock by its address
  function automatic int mb_x_of(input int addr);
    return mbaff ? (addr / 2) % width : addr % width;
  endfunction

  function automatic int mb_y_of(input int addr);
    return mbaff ? 2 * ((addr / 2) / width) + addr % 2 : addr / width;
  endfunction

  `include "tb_dbf_ref.svh"

  // Picture line of row r of a macroblock; a field macroblock takes every second line of its pair
  function automatic int luma_line(input int addr, input int r);
    if (is_field_mb(addr)) return 32 * (mb_y_of(addr) / 2) + 2 * r + mb_y_of(addr) % 2;
    return 16 * mb_y_of(addr) + r;
  endfunction

  function automatic int chroma_line(input int addr, input int r);
    if (is_field_mb(addr)) return 16 * (mb_y_of(addr) / 2) + 2 * r + mb_y_of(addr) % 2;
    return 8 * mb_y_of(addr) + r;
  endfunction

  // Address of a sample in the tiled slot
  function automatic logic [39:0] luma_addr(input int x, input int y);
    int page;
    int page_cols;
    int yp;
    int block_row;
    int line;
    page_cols = (width + 1) / 2;
    if (structure != 0) y = 2 * y + (structure == 2 ? 1 : 0);
    page = (y / 32) * page_cols + x / 32;
    yp = y % 32;
    block_row = frame_order ? yp / 4 : (yp % 2) * 4 + yp / 8;
    line = frame_order ? yp % 4 : (yp / 2) % 4;
    return slot_base + 40'(page * 2048 + (block_row * 2 + (x % 32) / 16) * 64 + line * 16 + x % 16);
  endfunction

  function automatic logic [39:0] chroma_addr(input int c, input int x, input int y);
    int page;
    int page_cols;
    int yp;
    int block_row;
    int line;
    page_cols = (width + 1) / 2;
    if (structure != 0) y = 2 * y + (structure == 2 ? 1 : 0);
    page = (y / 16) * page_cols + x / 16;
    yp = y % 16;
    block_row = frame_order ? yp / 4 : (yp % 2) * 2 + yp / 8;
    line = frame_order ? yp % 4 : (yp / 2) % 4;
    return slot_base + 40'(page * 2048 + 1024 + (block_row * 2 + (x % 16) / 8) * 64 + line * 16 + (x % 8) * 2 + c);
  endfunction

  function automatic logic [39:0] emap_addr(input int addr);
    int page_rows;
    int index;
    page_rows = structure != 0 ? height : (height + 1) / 2;
    index = mb_y_of(addr) * width + mb_x_of(addr);
    if (structure != 0)
      index = (2 * (addr / width) + (structure == 2 ? 1 : 0)) * width + addr % width;
    return slot_base + 40'((width + 1) / 2 * page_rows * 2048 + index);
  endfunction

  // Expected contents of the slot
  task automatic fill_expected();
    expected.delete();
    for (int y = 0; y < height * 16; y++)
      for (int x = 0; x < width * 16; x++) expected[luma_addr(x, y)] = 8'(luma[y][x]);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < height * 8; y++)
        for (int x = 0; x < width * 8; x++) expected[chroma_addr(c, x, y)] = 8'(chroma[c][y][x]);
    for (int addr = 0; addr < width * height; addr++)
      expected[emap_addr(addr)] = ctrls[addr].rec.emap;
  endtask

  // Every expected byte was written
  task automatic check_memory();
    int bad;
    bad = 0;
    foreach (expected[a]) begin
      if (!memory.exists(a) || memory[a] != expected[a]) begin
        if (bad < 8)
          $display(
              "ERROR: byte at %h is %0d, expected %0d",
              a,
              memory.exists(
                  a
              ) ? int'(memory[a]) : -1,
              expected[a]
          );
        bad++;
      end
    end
    if (bad != 0 || write_errors != 0) begin
      $display("ERROR: %0d bytes differ at the end, %0d bytes differed when written", bad,
               write_errors);
      errors++;
    end
  endtask

  // Drive one broadcast word from the falling edge
  task automatic send_word(input bc_kind_e kind, input int index, input int slot,
                           input logic [255:0] data, input bit last);
    recbc.valid = 1'b1;
    recbc.kind = kind;
    recbc.index = 6'(index);
    recbc.slice_slot = 3'(slot);
    recbc.data = data;
    recbc.last = last;
    @(negedge clk);
    recbc.valid = 1'b0;
  endtask

  // Draw a slice starting at first_mb
  task automatic plan_slice(input int slice, input int first_mb);
    slice_start[slice] = first_mb;
    slice_slot[slice] = slice % SLICE_SLOTS;
    slice_disable[slice] = $urandom_range(0, 5) < 3 ? 0 : $urandom_range(1, 2);
    if (force_disable >= 0) slice_disable[slice] = force_disable;
    slice_alpha[slice] = $urandom_range(0, 12) - 6;
    slice_beta[slice] = $urandom_range(0, 12) - 6;
    slice_cb[slice] = $urandom_range(0, 24) - 12;
    slice_cr[slice] = $urandom_range(0, 24) - 12;
    for (int l = 0; l < 2; l++) begin
      for (int e = 0; e < 32; e++) begin
        serials[slice][l][e]  = $urandom_range(100, 103);
        parities[slice][l][e] = structure != 0 ? $urandom_range(1, 2) : 0;
      end
    end
  endtask

  // Broadcast word 0 and both lists of a planned slice
  task automatic send_slice(input int slice);
    slice_rec_t rec;
    int slot;
    slot = slice_slot[slice];
    rec = slice_rec_t'({8{$urandom()}});
    rec.kind = REC_SLICE;
    rec.first_mb = 16'(slice_start[slice]);
    rec.disable_deblocking = 2'(slice_disable[slice]);
    rec.alpha_offset_div2 = 4'(slice_alpha[slice]);
    rec.beta_offset_div2 = 4'(slice_beta[slice]);
    rec.chroma_qp_offset = 5'(slice_cb[slice]);
    rec.second_chroma_qp_offset = 5'(slice_cr[slice]);
    send_word(BC_SLICE, 0, slot, 256'(rec), 1'b0);
    for (int l = 0; l < 2; l++) begin
      for (int w = 0; w < 16; w++) begin
        ref_entry_t e0;
        ref_entry_t e1;
        e0 = ref_entry_t'({4{$urandom()}});
        e1 = ref_entry_t'({4{$urandom()}});
        e0.serial = 16'(serials[slice][l][2*w]);
        e1.serial = 16'(serials[slice][l][2*w+1]);
        e0.parity = parity_e'(parities[slice][l][2*w]);
        e1.parity = parity_e'(parities[slice][l][2*w+1]);
        send_word(BC_SLICE, 8 + l * 16 + w, slot, {e1, e0}, 1'b0);
      end
    end
  endtask

  // Random macroblock facts and motion; the bottom macroblock of a pair
  // follows its top one in kind and concealment
  task automatic make_mb(input int addr, input int slice);
    mb_rec_t rec;
    mb_ctrl_t ctrl;
    mb_motion_t mo;
    int pick;
    int mx;
    int my;
    bit bottom;
    bit concealed;
    mx = mb_x_of(addr);
    my = mb_y_of(addr);
    bottom = mbaff && addr % 2 == 1;
    rec = mb_rec_t'({8{$urandom()}});
    rec.kind = REC_MB;
    rec.mb_addr = 16'(addr);
    rec.mb_x = 8'(mx);
    rec.mb_y = 8'(my);
    pick = $urandom_range(0, 99);
    if (pick < 15) rec.mb_class = MB_I4X4;
    else if (pick < 25) rec.mb_class = MB_I16X16;
    else if (pick < 30) rec.mb_class = MB_IPCM;
    else if (pick < 80) rec.mb_class = MB_INTER;
    else rec.mb_class = MB_P_SKIP;
    rec.qp = 6'($urandom_range(16, 51));
    rec.transform_8x8 = rec.mb_class inside {MB_INTER, MB_I8X8} && $urandom_range(0, 2) == 0;
    rec.nonzero = rec.mb_class == MB_P_SKIP ? 16'h0 : 16'($urandom());
    if (rec.transform_8x8) begin
      for (int k = 0; k < 4; k++) rec.nonzero[4*k+:4] = rec.nonzero[4*k] ? 4'hf : 4'h0;
    end
    if (bottom && (pair_mix == 0 || !is_concealed(addr - 1))) rec.field = ctrls[addr-1].rec.field;
    ctrl = '0;
    ctrl.slice_slot = 3'(slice_slot[slice]);
    ctrl.last_in_pic = addr == width * height - 1;
    if (mbaff && pair_mix > 0) concealed = $urandom_range(0, 99) < pair_mix;
    else if (bottom) concealed = is_concealed(addr - 1);
    else concealed = $urandom_range(0, 19) == 0;
    if (concealed) begin
      ctrl.conceal = CONCEAL_TEMPORAL;
      rec.mb_class = MB_P_SKIP;
      rec.nonzero = '0;
      rec.transform_8x8 = 1'b0;
      rec.emap = EMAP_CONCEALED;
    end else begin
      rec.emap = $urandom_range(0, 9) == 0 ? EMAP_ERROR_REF : EMAP_DECODED;
    end
    ctrl.rec = rec;
    ctrls[addr] = ctrl;
    mb_slice[addr] = slice;
    if (bottom) count_mix(addr - 1);

    // Motion per 8x8 partition with small vectors; a field macroblock names 2 fields per entry
    mo = '0;
    mo.mb_addr = 16'(addr);
    mo.mb_x = 8'(mx);
    mo.mb_y = 8'(my);
    mo.slice_slot = 3'(slice_slot[slice]);
    mo.intra = is_intra(addr);
    mo.field = rec.field;
    for (int p = 0; p < 4; p++) begin
      logic [1:0] flags;
      logic [1:0][4:0] refs;
      flags   = mo.intra ? 2'b00 : 2'($urandom_range(1, 3));
      refs[0] = 5'($urandom_range(0, is_field_mb(addr) ? 7 : 3));
      refs[1] = 5'($urandom_range(0, is_field_mb(addr) ? 7 : 3));
      for (int k = 0; k < 4; k++) begin
        mo.blocks[4*p+k].pred_flags = flags;
        mo.blocks[4*p+k].ref_idx = refs;
        for (int l = 0; l < 2; l++) begin
          mo.blocks[4*p+k].mv[l].x = 16'($urandom_range(0, 8) - 4);
          mo.blocks[4*p+k].mv[l].y = 16'($urandom_range(0, 8) - 4);
        end
      end
    end
    motions[addr] = mo;
  endtask

  // Count a pair whose macroblocks differ in concealment, or that is concealed whole
  function automatic void count_mix(input int top);
    bit top_concealed;
    bit bottom_concealed;
    int kind;
    top_concealed = is_concealed(top);
    bottom_concealed = is_concealed(top + 1);
    kind = -1;
    if (!top_concealed && bottom_concealed) kind = ctrls[top].rec.field ? 0 : 1;
    else if (top_concealed && bottom_concealed) kind = 2;
    else if (top_concealed) kind = ctrls[top+1].rec.field ? 3 : 4;
    if (kind >= 0) mix_count[kind]++;
  endfunction

  // Samples near a base level per macroblock, so that most edges pass the alpha and beta tests
  task automatic make_samples(input int addr);
    int base;
    int mx;
    mx   = mb_x_of(addr);
    base = $urandom_range(30, 220);
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        luma[luma_line(addr, y)][mx*16+x] =
            clip3(0, 255, base + $urandom_range(0, 12) - 6 + (x / 4) * ($urandom_range(0, 4) - 2));
      end
    end
    for (int c = 0; c < 2; c++) begin
      int cbase;
      cbase = $urandom_range(60, 200);
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          chroma[c][chroma_line(addr, y)][mx*8+x] = monochrome ? 128 :
              clip3(0, 255, cbase + $urandom_range(0, 8) - 4);
        end
      end
    end
  endtask

  // Every sample of the picture belongs to exactly one macroblock row
  task automatic check_placed();
    int missing;
    missing = 0;
    for (int y = 0; y < height * 16; y++)
      for (int x = 0; x < width * 16; x++) missing += int'(luma[y][x] < 0);
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < height * 8; y++)
        for (int x = 0; x < width * 8; x++) missing += int'(chroma[c][y][x] < 0);
    if (missing != 0) begin
      $display("ERROR: %0d samples of the picture belong to no macroblock row", missing);
      errors++;
    end
  endtask

  function automatic string mb_kind(input int addr);
    string kind;
    kind = ctrls[addr].rec.field ? "field" : "frame";
    return is_concealed(addr) ? {"concealed ", kind} : kind;
  endfunction

  // Check that every luma and chroma line of every pair area was written
  task automatic check_pair_lines();
    for (int pair = 0; pair < width * height / 2; pair++) begin
      int px;
      int py;
      int lines;
      px = pair % width;
      py = pair / width;
      lines = 0;
      for (int y = 0; y < 32; y++) begin
        bit whole;
        whole = 1;
        for (int x = 0; x < 16; x++) whole &= memory.exists(luma_addr(px * 16 + x, py * 32 + y));
        if (!monochrome && y < 16) begin
          for (int c = 0; c < 2; c++)
          for (int x = 0; x < 8; x++)
          whole &= memory.exists(chroma_addr(c, px * 8 + x, py * 16 + y));
        end
        if (!whole) begin
          if (unwritten_lines < 8) begin
            $display("ERROR: line %0d of pair %0d not written, top %s, bottom %s", y, pair,
                     mb_kind(2 * pair), mb_kind(2 * pair + 1));
          end
          lines++;
        end
      end
      unwritten_lines += lines;
      if (lines != 0) errors++;
    end
  endtask

  // Write the reconstruction of the macroblock in step 5 and push the motion of step 1
  task automatic step_traffic();
    int rid;
    int mid;
    rid = step_id[5];
    mid = step_id[1];
    fork
      begin
        if (rid >= 0) begin
          for (int r = 0; r < 24; r++) begin
            int mx;
            mx = mb_x_of(rid);
            recon.wr_en = 1'b1;
            recon.wr_addr = 5'(r);
            recon.wr_bank = expect_bank[0];
            for (int k = 0; k < 16; k++) begin
              if (r < 16) recon.wr_data[k*8+:8] = 8'(recon_luma[luma_line(rid, r)][mx*16+k]);
              else recon.wr_data[k*8+:8] = 8'(recon_chroma[k/8][chroma_line(rid, r-16)][mx*8+k%8]);
            end
            @(negedge clk);
          end
          recon.wr_en = 1'b0;
        end
      end
      begin
        if (mid >= 0) begin
          motion.valid  = 1'b1;
          motion.motion = motions[mid];
          @(negedge clk);
          while (motion.ready !== 1'b1) @(negedge clk);
          motion.valid = 1'b0;
        end
      end
    join
  endtask

  // Raise one pulse and move the steps
  task automatic pulse(input int staged);
    @(negedge clk);
    while (sync.dbf_ready !== 1'b1) @(negedge clk);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    sync.dbf_pulse = 1'b1;
    @(negedge clk);
    sync.dbf_pulse = 1'b0;
    for (int s = DBF_STEP; s > 0; s--) step_id[s] = step_id[s-1];
    step_id[0] = staged;
    sync.step_valid = {sync.step_valid[BE_STEPS-2:0], staged >= 0};
    sync.step_ctrl = {sync.step_ctrl[BE_STEPS-2:0], staged >= 0 ? ctrls[staged] : mb_ctrl_t'(0)};
    expect_bank++;
  endtask

  // Draw the whole picture and deblock it with the model
  task automatic plan_picture();
    int slice_left;
    int unit;
    unit = mbaff ? 2 : 1;
    num_slices = 0;
    slice_left = 0;
    for (int addr = 0; addr < width * height; addr++) begin
      if (slice_left == 0 && addr % unit == 0) begin
        plan_slice(num_slices, addr);
        num_slices++;
        slice_left = unit * $urandom_range(1, width * height / unit);
      end
      make_mb(addr, num_slices - 1);
      slice_left--;
    end
    for (int y = 0; y < height * 16; y++) for (int x = 0; x < width * 16; x++) luma[y][x] = -1;
    for (int c = 0; c < 2; c++)
      for (int y = 0; y < height * 8; y++) for (int x = 0; x < width * 8; x++) chroma[c][y][x] = -1;
    for (int addr = 0; addr < width * height; addr++) make_samples(addr);
    check_placed();
    recon_luma   = luma;
    recon_chroma = chroma;
    deblock_picture();
    fill_expected();

    // Count what the picture exercises
    begin
      int changed;
      int field_mbs;
      int mixed_left;
      int field_above;
      changed = 0;
      field_mbs = 0;
      mixed_left = 0;
      field_above = 0;
      for (int y = 0; y < height * 16; y++)
      for (int x = 0; x < width * 16; x++) changed += int'(luma[y][x] != recon_luma[y][x]);
      for (int addr = 0; addr < width * height; addr++) begin
        field_mbs += int'(is_field_mb(addr));
        if (mbaff && addr % 2 == 0 && mb_x_of(addr) > 0)
          mixed_left += int'(is_field_mb(addr) != is_field_mb(addr - 2));
        if (mbaff && addr % 2 == 0 && mb_y_of(addr) > 0) begin
          field_above += int'(!is_field_mb(addr) && is_field_mb(addr - 2 * width));
        end
      end
      $display(
          "tb_dbf: %0d slices, %0d field macroblocks, %0d mixed left pair edges, %0d frame pairs under field pairs, %0d luma samples changed",
          num_slices, field_mbs, mixed_left, field_above, changed);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pics=%d", num_pics)) num_pics = 3;
    if (!$value$plusargs("mono=%d", mono_percent)) mono_percent = 0;
    if (!$value$plusargs("mbaff=%d", mbaff_percent)) mbaff_percent = 0;
    if (!$value$plusargs("field=%d", field_percent)) field_percent = 50;
    if (!$value$plusargs("max_width=%d", max_width)) max_width = 6;
    if (!$value$plusargs("width=%d", fixed_width)) fixed_width = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("disable=%d", force_disable)) force_disable = -1;
    if (!$value$plusargs("flush_pic=%d", flush_pic)) flush_pic = -1;
    if (!$value$plusargs("hold_flush=%d", hold_flush)) hold_flush = 0;
    if (!$value$plusargs("reset_pic=%d", reset_pic)) reset_pic = -1;
    if (!$value$plusargs("start_flush_pic=%d", start_flush_pic)) start_flush_pic = -1;
    idle_flush = $test$plusargs("idle_flush");
    if (!$value$plusargs("pair_mix=%d", pair_mix)) pair_mix = 0;
    flush_cycle = -1;
    void'($urandom(seed));
    $display("tb_dbf: seed %0d, %0d pictures", seed, num_pics);
    errors = 0;
    cycle = 0;
    busy_sum = 0;
    busy_max = 0;
    busy_count = 0;
    pair_sum = 0;
    pair_count = 0;
    drain_max = 0;
    counting = 1'b0;
    expect_bank = 0;
    bursts = 0;
    picdone_seen = 0;
    unwritten_lines = 0;
    foreach (mix_count[k]) mix_count[k] = 0;
    foreach (step_id[s]) step_id[s] = -1;
    rst_n = 1'b0;
    sync.pic_start = 1'b0;
    sync.pic = '0;
    sync.dbf_pulse = 1'b0;
    sync.step_valid = '0;
    sync.step_ctrl = '0;
    sync.flush = 1'b0;
    sync.flush_timeout = 1'b0;
    recbc.valid = 1'b0;
    recbc.kind = BC_PIC;
    recbc.index = '0;
    recbc.slice_slot = '0;
    recbc.data = '0;
    recbc.last = 1'b0;
    recon.wr_en = 1'b0;
    recon.wr_addr = '0;
    recon.wr_data = '0;
    recon.wr_bank = 1'b0;
    motion.valid = 1'b0;
    motion.motion = '0;
    ctxtab.entry = '0;
    ctxtab.cpl_base = '0;
    ctxtab.cpl_bytes = '0;
    ctxtab.entry[3].open = 1'b1;
    ctxtab.entry[3].dpb_base = DPB_BASE;
    ctxtab.entry[3].slots = 6'd8;
    ctxtab.entry[3].slot_bytes = SLOT_BYTES;
    repeat (5) @(negedge clk);
    if (sync.dbf_ready !== 1'b0 || motion.ready !== 1'b0) begin
      $display("ERROR: ready high in reset");
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);

    for (int p = 0; p < num_pics; p++) begin
      pic_rec_t pic;
      int start_cycle;
      int done_before;
      int abandon_at;
      bit abandoned;
      width = $urandom_range(2, max_width);
      mbaff = $urandom_range(0, 99) < mbaff_percent;
      monochrome = $urandom_range(0, 99) < mono_percent;
      pic_slot = $urandom_range(0, 7);
      slot_base = DPB_BASE + 40'(pic_slot * SLOT_BYTES);
      memory.delete();
      write_errors = 0;
      if (mbaff) begin
        if ($urandom_range(0, 9) == 0) width = 1;
        height = 2 * $urandom_range(1, MAX_H / 2);
        frame_order = 0;
        structure = 0;
      end else begin
        height = $urandom_range(2, MAX_H - 1);
        frame_order = $urandom_range(0, 99) >= field_percent;
        structure = frame_order ? 0 : $urandom_range(0, 2);
      end
      if (fixed_width > 0) width = fixed_width;
      pic = '0;
      pic.kind = REC_PIC;
      pic.width_mbs = 9'(width);
      pic.height_mbs = 8'(structure != 0 ? 2 * height : height);
      pic.chroma_format = monochrome ? 2'd0 : 2'd1;
      pic.frame_mbs_only = frame_order;
      pic.mbaff = mbaff;
      pic.structure = parity_e'(structure);
      pic.ctx = 4'd3;
      pic.job = 4'(p);
      pic.slot = 5'(pic_slot);
      pic.serial = 16'(500 + p);
      $display(
          "tb_dbf: picture %0d, %0dx%0d macroblocks in slot %0d, %s order, %s%s", p, width, height,
          pic_slot, frame_order ? "frame" : "parity",
          mbaff ? "MBAFF frame" : (structure == 0 ? "frame" : (structure == 1 ? "top field" : "bottom field")),
          monochrome ? ", monochrome" : "");
      plan_picture();

      // Flush with no picture open, before the first picture and after each report
      if (idle_flush) begin
        done_before = picdone_seen;
        repeat ($urandom_range(0, 20)) @(negedge clk);
        sync.flush = 1'b1;
        sync.flush_timeout = 1'($urandom_range(0, 1));
        @(negedge clk);
        sync.flush = 1'b0;
        sync.flush_timeout = 1'b0;
        repeat (100) @(negedge clk);
        if (picdone_seen != done_before) begin
          $display("ERROR: picture reported after a flush with no picture open (ctx %0d, job %0d)",
                   picdone_info.ctx, picdone_info.job);
          errors++;
        end
      end

      // Flush in the cycle of the picture start
      if (p == start_flush_pic) begin
        bit timeout;
        timeout = 1'($urandom_range(0, 1));
        done_before = picdone_seen;
        sync.pic = pic;
        sync.pic_start = 1'b1;
        sync.flush = 1'b1;
        sync.flush_timeout = timeout;
        send_word(BC_PIC, 0, 0, 256'(pic), 1'b1);
        sync.pic_start = 1'b0;
        sync.flush = 1'b0;
        sync.flush_timeout = 1'b0;
        while (picdone_seen == done_before) @(negedge clk);
        if (!picdone_info.aborted || picdone_info.timeout != timeout || picdone_info.errmb != 0 ||
            picdone_info.job != 4'(p) || picdone_info.serial != 16'(500 + p)) begin
          $display("ERROR: picture %0d flushed at its start reported job %0d serial %0d errmb %0d aborted %0d timeout %0d",
                   p, picdone_info.job, picdone_info.serial, picdone_info.errmb, picdone_info.aborted,
                   picdone_info.timeout);
          errors++;
        end
        $display("tb_dbf: picture %0d flushed at its start", p);
        repeat (20) @(negedge clk);
        continue;
      end

      sync.pic = pic;
      sync.pic_start = 1'b1;
      send_word(BC_PIC, 0, 0, 256'(pic), 1'b1);
      sync.pic_start = 1'b0;
      start_cycle = cycle;
      done_before = picdone_seen;

      abandon_at = (p == flush_pic || p == reset_pic) ? $urandom_range(1, width * height - 1) : -1;
      abandoned = 0;
      for (int addr = 0; addr < width * height; addr++) begin
        if (addr == abandon_at && p == flush_pic) begin
          bit timeout;
          $display("tb_dbf: flush at macroblock %0d", addr);
          repeat ($urandom_range(0, 60)) @(negedge clk);
          // Hold the write port from a burst offered at the flush, as the interconnect can
          if (hold_flush != 0) begin
            for (int t = 0; t < 400 && !pix_wr.req_valid; t++) @(negedge clk);
            hold_port = pix_wr.req_valid;
          end
          timeout = 1'($urandom_range(0, 1));
          sync.flush  = 1'b1;
          sync.flush_timeout = timeout;
          flush_cycle = cycle;
          @(negedge clk);
          sync.flush = 1'b0;
          sync.flush_timeout = 1'b0;
          sync.step_valid = '0;
          foreach (step_id[k]) step_id[k] = -1;
          // The held burst stays offered as it was, and the picture is not reported meanwhile,
          // because the back end waits for that report before the fence of its context ends
          if (hold_port) begin
            logic [39:0] held_addr;
            ctx_t held_ctx;
            job_t held_job;
            held_addr = pix_wr.req_addr;
            held_burst_addr = pix_wr.req_addr;
            held_open = 1'b1;
            held_ctx = pix_wr.req_ctx;
            held_job = pix_wr.req_job;
            for (int t = 0; t < hold_flush; t++) begin
              @(negedge clk);
              if (!pix_wr.req_valid || pix_wr.req_addr != held_addr || pix_wr.req_ctx != held_ctx
                  || pix_wr.req_job != held_job) begin
                $display("ERROR: burst withdrawn or changed while the port held it after the flush");
                errors++;
                break;
              end
              if (picdone_seen != done_before) begin
                $display("ERROR: picture reported while a burst of it waited for the port");
                errors++;
                break;
              end
            end
            hold_port = 1'b0;
            held_flushes++;
            $display("tb_dbf: write port held for %0d cycles after the flush", hold_flush);
          end
          while (picdone_seen == done_before) @(negedge clk);
          if (!picdone_info.aborted || picdone_info.timeout != timeout || picdone_info.job != 4'(p)) begin
            $display("ERROR: picture done after a flush: aborted %0d, timeout %0d for %0d, job %0d",
                     picdone_info.aborted, picdone_info.timeout, timeout, picdone_info.job);
            errors++;
          end
          repeat (50) @(negedge clk);
          flush_cycle = -1;
          abandoned   = 1;
          break;
        end
        if (addr == abandon_at && p == reset_pic) begin
          $display("tb_dbf: reset at macroblock %0d", addr);
          repeat ($urandom_range(0, 60)) @(negedge clk);
          rst_n = 1'b0;
          sync.step_valid = '0;
          foreach (step_id[k]) step_id[k] = -1;
          repeat (4) begin
            @(negedge clk);
            if (sync.dbf_ready !== 1'b0 || motion.ready !== 1'b0 || pix_wr.req_valid !== 1'b0 ||
                picdone.valid !== 1'b0) begin
              $display("ERROR: dbf active in reset");
              errors++;
            end
          end
          rst_n = 1'b1;
          expect_bank = 0;
          abandoned = 1;
          break;
        end
        for (int s = 0; s < num_slices; s++) begin
          if (slice_start[s] == addr) begin
            step_traffic();
            send_slice(s);
            pulse(-1);
          end
        end
        step_traffic();
        pulse(addr);
      end
      if (abandoned) begin
        $display("tb_dbf: picture %0d abandoned, %0d bytes differed when written", p, write_errors);
        if (write_errors != 0) errors++;
        continue;
      end
      for (int k = 0; k < DBF_STEP; k++) begin
        step_traffic();
        pulse(-1);
      end
      while (picdone_seen == done_before) @(negedge clk);
      pic_cycles = cycle - start_cycle;

      // Picture done fields, then the slot contents
      begin
        int concealed;
        concealed = 0;
        for (int a = 0; a < width * height; a++)
        if (ctrls[a].rec.emap == EMAP_CONCEALED) concealed++;
        if (picdone_info.errmb != 32'(concealed) || picdone_info.slot != 5'(pic_slot) ||
            picdone_info.aborted || picdone_info.timeout || picdone_info.ctx != 4'd3 ||
            picdone_info.serial != 16'(500 + p)) begin
          $display("ERROR: picture done fields: errmb %0d expected %0d, slot %0d",
                   picdone_info.errmb, concealed, picdone_info.slot);
          errors++;
        end
      end
      check_memory();
      if (mbaff) check_pair_lines();
      $display(
          "tb_dbf: picture %0d checked, %0d cycles, %0d cycles per macroblock, %0d errors so far",
          p, pic_cycles, pic_cycles / (width * height), errors);
    end

    if (busy_count > 0) begin
      $display(
          "tb_dbf: cycles per macroblock: mean %0d, max %0d over %0d; last of a picture, with the drain: max %0d",
          busy_sum / busy_count, busy_max, busy_count, drain_max);
    end
    if (pair_count > 0) begin
      $display("tb_dbf: cycles per macroblock of MBAFF frames: mean %0d over %0d",
               pair_sum / pair_count, pair_count);
    end
    if (pair_mix > 0) begin
      $display(
          "tb_dbf: pairs with a concealed bottom under a field top %0d, under a frame top %0d, both concealed %0d, concealed top over a field bottom %0d, over a frame bottom %0d",
          mix_count[0], mix_count[1], mix_count[2], mix_count[3], mix_count[4]);
      foreach (mix_count[k]) begin
        if (mix_count[k] == 0) begin
          $display("ERROR: no pair of mix %0d was drawn", k);
          errors++;
        end
      end
    end
    if (hold_flush != 0 && held_flushes == 0) begin
      $display("ERROR: no flush found a burst to hold");
      errors++;
    end
    $display("tb_dbf: %0d pictures run, %0d errors", num_pics, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

  // Watchdog
  initial begin
    #50000000;
    $display("ERROR: watchdog expired");
    $display("RESULT: FAIL");
    $finish;
  end

endmodule
