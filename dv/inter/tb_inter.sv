// ntv_inter testbench
module tb_inter;
  import ntv_pkg::*;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_new_mb(
    input int shape,
    input int bi_all
  );
  import "DPI-C" function int tb_win_beats(input int i);
  import "DPI-C" function void tb_win_info(
    input  int i,
    output int chroma,
    output int list,
    output int block,
    output int width4,
    output int height4,
    output int mvx,
    output int mvy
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
    sync.pulse = 1'b0;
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
    win.mv = '0;
    win.row = '0;
    win.last = 1'b0;
    win.last_of_mb = 1'b0;
    win.samples = '0;
  end

  // Pulse one macroblock into step 4; the testbench drives on falling edges
  task automatic pulse_mb(input bit inter_mb);
    @(negedge clk);
    while (!sync.inter_ready) @(negedge clk);
    sync.pulse = 1'b1;
    @(negedge clk);
    sync.pulse = 1'b0;
    sync.step_valid[4] = 1'b1;
    sync.step_ctrl[4].rec.mb_class = inter_mb ? MB_INTER : MB_I4X4;
    bank = !bank;
  endtask

  // Send every window of the macroblock, optionally with idle cycles
  task automatic send_windows(input int count);
    int chroma, list, block, width4, height4, mvx, mvy;
    bit [1727:0] samples;
    bit taken;
    for (int i = 0; i < count; i++) begin
      tb_win_info(i, chroma, list, block, width4, height4, mvx, mvy);
      for (int b = 0; b < tb_win_beats(i); b++) begin
        while (gaps && ($urandom % 3) == 0) @(negedge clk);
        tb_win_beat(i, b, samples);
        win.valid = 1'b1;
        win.chroma = chroma[0];
        win.list = list[0];
        win.block = 4'(block);
        win.width4 = 2'(width4);
        win.height4 = 2'(height4);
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
    int shape, count, start, cycles, mbs, worst;
    int total[6];
    int runs [6];
    if (!$value$plusargs("case=%d", case_id)) case_id = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_seed(seed);
    gaps = (case_id == 0);
    for (int s = 0; s < 6; s++) begin
      total[s] = 0;
      runs[s]  = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    mbs   = 0;
    worst = 0;
    for (int n = 0; n < 60; n++) begin
      // An intra macroblock needs no window
      if (n % 7 == 3) begin
        pulse_mb(1'b0);
        repeat (2) @(negedge clk);
        if (!sync.inter_ready) begin
          $display("inter: not ready for an intra macroblock");
          errors++;
        end
        continue;
      end
      shape = (case_id == 1) ? 4 : n % 6;
      count = tb_new_mb(shape, (case_id == 1) || (n % 5 == 0));
      pulse_mb(1'b1);
      start = $time / 10;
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
    $display("inter: case %0d seed %0d: %0d macroblocks, worst %0d cycles, %s", case_id, seed, mbs,
             worst, (errors == 0) ? "passed" : "FAILED");
    $finish;
  end

  initial begin
    #50000000;
    $display("inter: time-out, FAILED");
    $finish;
  end

endmodule
