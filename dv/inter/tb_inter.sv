// ntv_inter testbench
module tb_inter;
  import ntv_pkg::*;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_new_mb(
    input int shape,
    input int bi_all,
    input int slot,
    input int conceal,
    input int field,
    input int bottom
  );
  import "DPI-C" function void tb_mbaff();
  import "DPI-C" function void tb_pic(
    output int structure,
    output int poc_top,
    output int poc_bottom
  );
  import "DPI-C" function void tb_new_slice(
    input int slot,
    input int kind
  );
  import "DPI-C" function void tb_slice(
    input  int slot,
    output int slice_type,
    output int weighted_pred,
    output int bipred_idc,
    output int luma_denom,
    output int chroma_denom
  );
  import "DPI-C" function void tb_ref(
    input  int slot,
    input  int list,
    input  int i,
    output int poc_top,
    output int poc_bottom,
    output int parity,
    output int long_term
  );
  import "DPI-C" function void tb_weight(
    input  int slot,
    input  int list,
    input  int i,
    output int luma_weight,
    output int luma_offset,
    output int cb_weight,
    output int cb_offset,
    output int cr_weight,
    output int cr_offset,
    output int luma_flag,
    output int chroma_flag
  );
  import "DPI-C" function int tb_count(input int i);
  import "DPI-C" function int tb_win_beats(input int i);
  import "DPI-C" function void tb_win_info(
    input  int i,
    output int chroma,
    output int list,
    output int block,
    output int width4,
    output int height4,
    output int mvx,
    output int mvy,
    output int pred_flags,
    output int ref_idx0,
    output int ref_idx1
  );
  import "DPI-C" function void tb_win_beat(
    input int i,
    input int beat,
    output bit [1727:0] samples
  );
  import "DPI-C" function int tb_check_row(
    input int row,
    input bit [127:0] data
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_refwin_if win ();
  ntv_mbbuf_if #(
      .DATA_W(128),
      .ADDR_W(5)
  ) pred ();

  ntv_inter dut (
      .clk  (clk),
      .rst_n(rst_n),
      .sync (sync),
      .recbc(recbc),
      .win  (win),
      .pred (pred)
  );

  int errors = 0;
  int seed;
  int case_id;
  bit gaps;
  logic [127:0] rows[2][24];
  bit bank = 0;

  // Collect the rows of both banks
  always_ff @(posedge clk) begin
    if (pred.wr_en) begin
      rows[pred.wr_bank][pred.wr_addr] <= pred.wr_data;
      if (pred.wr_bank != bank) begin
        $display("inter: write to bank %0d while the step owns bank %0d", pred.wr_bank, bank);
        errors <= errors + 1;
      end
    end
  end

  initial begin
    sync.pic_start = 1'b0;
    sync.pic = '0;
    sync.inter_pulse = 1'b0;
    sync.step_valid = '0;
    sync.step_ctrl = '0;
    sync.flush = 1'b0;
    recbc.valid = 1'b0;
    recbc.kind = BC_PIC;
    recbc.index = '0;
    recbc.slice_slot = '0;
    recbc.data = '0;
    recbc.last = 1'b0;
    win.valid = 1'b0;
    win.chroma = 1'b0;
    win.list = 1'b0;
    win.block = '0;
    win.width4 = '0;
    win.height4 = '0;
    win.pred_flags = '0;
    win.ref_idx = '0;
    win.mv = '0;
    win.row = '0;
    win.last = 1'b0;
    win.last_of_mb = 1'b0;
    win.samples = '0;
  end

  // Pulse one macroblock into step 4; the testbench drives on falling edges
  task automatic pulse_mb(input bit inter_mb, input int slot, input bit conceal, input bit field,
                          input bit bottom);
    @(negedge clk);
    while (!sync.inter_ready) @(negedge clk);
    sync.inter_pulse = 1'b1;
    @(negedge clk);
    sync.inter_pulse = 1'b0;
    sync.step_valid[4] = 1'b1;
    sync.step_ctrl[4].rec.mb_class = !inter_mb ? MB_I4X4 : (conceal ? MB_P_SKIP : MB_INTER);
    sync.step_ctrl[4].slice_slot = 3'(slot);
    sync.step_ctrl[4].conceal = conceal ? CONCEAL_TEMPORAL : CONCEAL_NONE;
    sync.step_ctrl[4].rec.field = field;
    sync.step_ctrl[4].rec.mb_y = MB_POS_W'(bottom);
    bank = !bank;
  endtask

  // Broadcast one record word
  task automatic send_word(input int slot, input int index, input beat_t data);
    @(negedge clk);
    recbc.valid = 1'b1;
    recbc.kind = BC_SLICE;
    recbc.slice_slot = 3'(slot);
    recbc.index = 6'(index);
    recbc.data = data;
    recbc.last = (index == SLICE_REC_WORDS - 1);
    @(negedge clk);
    recbc.valid = 1'b0;
  endtask

  // New slice parameters for a slot, sent as the 56 words of a slice record
  task automatic send_slice(input int slot, input int kind);
    slice_rec_t head;
    int slice_type, weighted_pred, bipred_idc, luma_denom, chroma_denom;
    tb_new_slice(slot, kind);
    tb_slice(slot, slice_type, weighted_pred, bipred_idc, luma_denom, chroma_denom);
    head = '0;
    head.kind = REC_SLICE;
    head.words = 8'(SLICE_REC_WORDS);
    head.slice_type = slice_type_e'(slice_type);
    head.weighted_pred = weighted_pred[0];
    head.weighted_bipred_idc = 2'(bipred_idc);
    head.luma_log2_denom = 3'(luma_denom);
    head.chroma_log2_denom = 3'(chroma_denom);
    head.num_ref_l0 = 6'd32;
    head.num_ref_l1 = 6'd32;
    send_word(slot, 0, beat_t'(head));
    for (int w = 1; w < SLICE_LIST0_WORD; w++) send_word(slot, w, '0);
    for (int w = SLICE_LIST0_WORD; w < SLICE_WEIGHT0_WORD; w++) begin
      ref_entry_t [1:0] pair;
      pair = '0;
      for (int e = 0; e < 2; e++) begin
        int poc_top, poc_bottom, parity, long_term;
        tb_ref(slot, (w - SLICE_LIST0_WORD) / 16, 2 * ((w - SLICE_LIST0_WORD) % 16) + e, poc_top,
               poc_bottom, parity, long_term);
        pair[e].valid = 1'b1;
        pair[e].slot = 5'($urandom_range(0, 31));
        pair[e].serial = 16'($urandom);
        pair[e].poc_top = poc_top;
        pair[e].poc_bottom = poc_bottom;
        pair[e].parity = parity_e'(parity);
        pair[e].long_term = long_term[0];
      end
      send_word(slot, w, beat_t'(pair));
    end
    for (int w = SLICE_WEIGHT0_WORD; w < SLICE_REC_WORDS; w++) begin
      weight_entry_t [3:0] quad;
      quad = '0;
      for (int e = 0; e < 4; e++) begin
        int lw, lo, cbw, cbo, crw, cro, lf, cf;
        tb_weight(slot, (w - SLICE_WEIGHT0_WORD) / 8, 4 * ((w - SLICE_WEIGHT0_WORD) % 8) + e, lw,
                  lo, cbw, cbo, crw, cro, lf, cf);
        quad[e].luma_weight = 9'(lw);
        quad[e].luma_offset = 8'(lo);
        quad[e].cb_weight = 9'(cbw);
        quad[e].cb_offset = 8'(cbo);
        quad[e].cr_weight = 9'(crw);
        quad[e].cr_offset = 8'(cro);
        quad[e].luma_flag = lf[0];
        quad[e].chroma_flag = cf[0];
        quad[e].reserved = 11'($urandom);
      end
      send_word(slot, w, beat_t'(quad));
    end
  endtask

  // Send the windows of the macroblock, optionally with idle cycles
  task automatic send_windows(input int count);
    int chroma, list, block, width4, height4, mvx, mvy, pred_flags, ref_idx0, ref_idx1;
    bit [1727:0] samples;
    bit taken;
    for (int i = 0; i < count; i++) begin
      tb_win_info(i, chroma, list, block, width4, height4, mvx, mvy, pred_flags, ref_idx0,
                  ref_idx1);
      for (int b = 0; b < tb_win_beats(i); b++) begin
        while (gaps && ($urandom % 3) == 0) @(negedge clk);
        tb_win_beat(i, b, samples);
        win.valid = 1'b1;
        win.chroma = chroma[0];
        win.list = list[0];
        win.block = 4'(block);
        win.width4 = 2'(width4);
        win.height4 = 2'(height4);
        win.pred_flags = 2'(pred_flags);
        win.ref_idx[0] = 5'(ref_idx0);
        win.ref_idx[1] = 5'(ref_idx1);
        win.mv.x = 16'(mvx);
        win.mv.y = 16'(mvy);
        win.row = 5'(9 * b);
        win.last = (b == tb_win_beats(i) - 1);
        win.last_of_mb = (b == tb_win_beats(i) - 1) && (i == count - 1);
        win.samples = samples;
        do begin
          taken = win.ready;
          @(negedge clk);
        end while (!taken);
        win.valid = 1'b0;
      end
    end
  endtask

  initial begin
    int shape, count, start, cycles, mbs, worst, slot, structure, poc_top, poc_bottom;
    int flushes = 0;
    bit conceal;
    bit field;
    int total[6];
    int runs[6];
    if (!$value$plusargs("case=%d", case_id)) case_id = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(seed);
    void'($urandom(seed));
    if (case_id == 2) tb_mbaff();
    tb_pic(structure, poc_top, poc_bottom);
    sync.pic.mbaff = (case_id == 2);
    sync.pic.structure = parity_e'(structure);
    sync.pic.poc_top = poc_top;
    sync.pic.poc_bottom = poc_bottom;
    gaps = (case_id != 1);
    for (int s = 0; s < 6; s++) begin
      total[s] = 0;
      runs[s]  = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    $display("inter: case %0d seed %0d: picture structure %0d, POC %0d and %0d", case_id, seed,
             structure, poc_top, poc_bottom);
    for (int s = 0; s < SLICE_SLOTS; s++) send_slice(s, $urandom_range(0, 4));
    mbs   = 0;
    worst = 0;
    for (int n = 0; n < 60; n++) begin
      // An intra macroblock needs no window
      if (n % 7 == 3) begin
        pulse_mb(1'b0, 0, 1'b0, 1'b0, 1'b0);
        repeat (2) @(negedge clk);
        if (!sync.inter_ready) begin
          $display("inter: not ready for an intra macroblock");
          errors++;
        end
        continue;
      end
      // Case 1 alternates explicit and implicit B slices, case 0 draws every kind of slice
      slot = $urandom_range(0, SLICE_SLOTS - 1);
      if (case_id == 1) begin
        send_slice(slot, (n % 2 == 0) ? 3 : 4);
      end else if ($urandom_range(0, 2) == 0) begin
        send_slice(slot, $urandom_range(0, 4));
      end
      conceal = (case_id != 1) && ($urandom_range(0, 8) == 0);
      shape   = (case_id == 1) ? 4 : n % 6;
      // Case 2 is an MBAFF frame whose pairs are field or frame pairs at random
      if (n % 2 == 0) field = (case_id == 2) && ($urandom_range(0, 1) == 1);
      count = tb_new_mb(shape, (case_id == 1) || (n % 5 == 0), slot, conceal, field, n % 2);
      pulse_mb(1'b1, slot, conceal, field, 1'(n % 2));
      start = $time / 10;

      // Abandon some macroblocks halfway by a flush; the next one must decode exactly
      if (case_id != 1 && n % 11 == 5) begin
        send_windows(count / 2);
        repeat ($urandom_range(0, 6)) @(negedge clk);
        sync.flush = 1'b1;
        @(negedge clk);
        sync.flush = 1'b0;
        sync.step_valid[4] = 1'b0;
        repeat (2) @(negedge clk);
        if (!sync.inter_ready) begin
          $display("inter: not ready after a flush");
          errors++;
        end
        flushes++;
        continue;
      end
      send_windows(count);
      while (!sync.inter_ready) @(negedge clk);
      cycles = $time / 10 - start;
      total[shape] += cycles;
      runs[shape]++;
      if (cycles > worst) worst = cycles;
      for (int r = 0; r < 24; r++) begin
        errors += tb_check_row(r, rows[bank][r]);
      end
      mbs++;
    end
    for (int s = 0; s < 6; s++) begin
      if (runs[s] != 0) begin
        $display("inter: shape %0d: %0d cycles per macroblock on average", s, total[s] / runs[s]);
      end
    end
    $display(
        "inter: windows with default %0d, explicit %0d, implicit %0d weights, %0d implicit fallbacks",
        tb_count(0), tb_count(1), tb_count(2), tb_count(3));
    $display("inter: case %0d seed %0d: %0d macroblocks, %0d flushed, worst %0d cycles, %s",
             case_id, seed, mbs, flushes, worst, (errors == 0) ? "passed" : "FAILED");
    $finish;
  end

  initial begin
    #50000000;
    $display("inter: time-out, FAILED");
    $finish;
  end

endmodule
