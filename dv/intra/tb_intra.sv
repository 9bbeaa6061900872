// ntv_intra testbench
module tb_intra;
  import ntv_pkg::*;

  // Reference model
  import "DPI-C" function void ntv_intra_4x4(
    input int mode,
    input int nb[13],
    input int avail,
    output int pred[16]
  );
  import "DPI-C" function void ntv_intra_8x8(
    input int mode,
    input int nb[25],
    input int avail,
    output int pred[64]
  );
  import "DPI-C" function void ntv_intra_16x16(
    input int mode,
    input int top[16],
    input int left[16],
    input int corner,
    input int avail,
    output int pred[256]
  );
  import "DPI-C" function void ntv_intra_chroma(
    input int mode,
    input int top[8],
    input int left[8],
    input int corner,
    input int avail,
    output int pred[64]
  );

  localparam int AVAIL_LEFT = 1;
  localparam int AVAIL_TOP = 2;
  localparam int AVAIL_TOP_RIGHT = 4;
  localparam int AVAIL_TOP_LEFT = 8;
  localparam int INTRA_STEP = 5;
  localparam int MAX_W = 256;
  localparam int RANDOM_MAX_W = 8;
  localparam int MAX_H = 6;

  typedef int rows_t[24][16];

  // Case settings
  int seed;
  int num_pics;
  int monochrome_percent;
  int constrained_percent;
  int mbaff_percent;
  int field_percent;
  int reset_pic;
  int flush_pic;
  int forced_width;
  int pcm_percent;
  int pair_mix;
  bit tight;
  bit no_write_window;

  logic clk;
  logic rst_n;

  ntv_sync_if sync ();
  ntv_recbc_if recbc ();
  ntv_mbbuf_if #(
      .DATA_W(128),
      .ADDR_W(5)
  ) pred ();
  ntv_mbbuf_if #(
      .DATA_W(256),
      .ADDR_W(5)
  ) resid ();
  ntv_mbbuf_if #(
      .DATA_W(128),
      .ADDR_W(5)
  ) recon ();

  ntv_intra dut (
      .clk(clk),
      .rst_n(rst_n),
      .sync(sync.intra),
      .recbc(recbc.sink),
      .pred(pred.consumer),
      .resid(resid.consumer),
      .recon(recon.producer)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Picture state: reconstruction before deblocking
  int width;
  int height;
  bit monochrome;
  bit mbaff;
  int pic_luma[MAX_H*16][MAX_W*16];
  int pic_chroma[2][MAX_H*8][MAX_W*8];
  bit luma_intra[MAX_H*16][MAX_W];
  bit chroma_intra[MAX_H*8][MAX_W];
  int slice_first;
  bit slice_constrained;

  // Macroblocks by id
  mb_ctrl_t mb_ctrl[int];
  rows_t mb_pred[int];
  rows_t mb_resid[int];
  rows_t mb_expected[int];
  logic [11:0][255:0] mb_pcm[int];
  int step_id[INTRA_STEP+1];

  // Pairs of mixed concealment: field top, frame top, both concealed, concealed top over field
  // and over frame bottom, with the intra macroblocks to the right and below (through lane 0,
  // line 31, or lane 1, line 30) that read them
  int pair_kind[MAX_H][MAX_W];
  int mix_count[5];
  int right_reads[5];
  int below_reads[5][2];
  bit top_conceal;
  bit top_field_bit;

  // Results
  int errors;
  int checked;
  int field_checked;

  // Intra modes seen in field macroblocks: 4x4, 8x8, 16x16, chroma
  bit field_modes[4][9];
  int cycle;
  int got[24][16];
  int got_count[24];
  int expect_bank;
  int pulse_cycle;
  int cycles_max[8];
  int cycles_sum[8];
  int cycles_count[8];

  always @(posedge clk) cycle <= cycle + 1;

  // Cycles from the pulse that brings a macroblock to its last reconstructed row
  int last_busy;
  always @(posedge clk) begin
    if (rst_n && sync.intra_pulse && sync.step_valid[INTRA_STEP-1]) pulse_cycle <= cycle;
    if (rst_n && recon.wr_en && recon.wr_addr == 5'd23) last_busy <= cycle - pulse_cycle;
  end

  // Collect reconstructed rows
  always @(posedge clk) begin
    if (rst_n && recon.wr_en) begin
      if (no_write_window) begin
        $display("ERROR: recon write after a flush at cycle %0d", cycle);
        errors++;
      end else if (step_id[INTRA_STEP] < 0) begin
        $display("ERROR: recon write for a bubble at cycle %0d", cycle);
        errors++;
      end else begin
        if (recon.wr_bank != expect_bank[0]) begin
          $display("ERROR: row %0d written to bank %0d", recon.wr_addr, recon.wr_bank);
          errors++;
        end
        for (int c = 0; c < 16; c++) got[recon.wr_addr][c] = int'(recon.wr_data[c*8+:8]);
        got_count[recon.wr_addr]++;
      end
    end
  end


  // Geometry of the macroblock being built
  int cur_addr;
  int cur_mx;
  int cur_my;
  int cur_pair_y;
  bit cur_bottom;
  bit cur_field;
  bit cur_pair_field;
  int cur_luma[16][16];

  // Frame line of macroblock row y (luma) or chroma row y; row -1 is the line above
  function automatic int luma_row(input int y);
    if (!mbaff) return cur_my * 16 + y;
    if (cur_field) return cur_pair_y * 32 + 2 * y + int'(cur_bottom);
    return cur_pair_y * 32 + int'(cur_bottom) * 16 + y;
  endfunction

  function automatic int chroma_row(input int y);
    if (!mbaff) return cur_my * 8 + y;
    if (cur_field) return cur_pair_y * 16 + 2 * y + int'(cur_bottom);
    return cur_pair_y * 16 + int'(cur_bottom) * 8 + y;
  endfunction

  // Frame line of a neighbour sample. A frame bottom macroblock of a field pair (concealed under
  // a field top) takes the last row of its top macroblock, pair line 30, as its line above,
  // because line 15 is in its own field.
  function automatic int neighbour_row(input bit chroma, input int x, input int y);
    int size;
    size = chroma ? 8 : 16;
    if (mbaff && cur_bottom && !cur_field && cur_pair_field && y < 0 && x >= 0 && x < size) begin
      return chroma ? cur_pair_y * 16 + 14 : cur_pair_y * 32 + 30;
    end
    return chroma ? chroma_row(y) : luma_row(y);
  endfunction

  // Frame line where ntv_dbf places row y: the top macroblock decides the kind of its pair
  function automatic int luma_place(input int y);
    if (!mbaff) return cur_my * 16 + y;
    if (cur_pair_field) return cur_pair_y * 32 + 2 * y + int'(cur_bottom);
    return cur_pair_y * 32 + int'(cur_bottom) * 16 + y;
  endfunction

  function automatic int chroma_place(input int y);
    if (!mbaff) return cur_my * 8 + y;
    if (cur_pair_field) return cur_pair_y * 16 + 2 * y + int'(cur_bottom);
    return cur_pair_y * 16 + int'(cur_bottom) * 8 + y;
  endfunction

  // Availability of the macroblock, or in MBAFF the pair, at an offset by slice and decoding order
  function automatic bit unit_available(input int dx, input int dy);
    int x;
    int y;
    int n;
    int current;
    int first;
    x = cur_mx + dx;
    y = (mbaff ? cur_pair_y : cur_my) + dy;
    current = mbaff ? cur_addr / 2 : cur_addr;
    first = mbaff ? slice_first / 2 : slice_first;
    if (x < 0 || x >= width || y < 0) return 0;
    n = y * width + x;
    return n < current && n >= first;
  endfunction

  // Availability of one sample outside the current macroblock (H.264 6.4.12), with
  // constrained intra prediction asking the macroblock that wrote the sample
  function automatic bit sample_available(input bit chroma, input int x, input int y, input bit intra);
    int size;
    bit frame_bottom;
    bit unit;
    int column;
    int row;
    size = chroma ? 8 : 16;
    frame_bottom = mbaff && !cur_field && cur_bottom;
    if (y >= size || (y >= 0 && x >= size)) return 0;
    if (x < 0 && y >= 0) unit = unit_available(-1, 0);
    else if (x < 0) unit = frame_bottom ? unit_available(-1, 0) : unit_available(-1, -1);
    else if (x < size) unit = frame_bottom ? 1'b1 : unit_available(0, -1);
    else unit = frame_bottom ? 1'b0 : unit_available(1, -1);
    if (!unit) return 0;
    if (!(intra && slice_constrained)) return 1;
    column = cur_mx + (x < 0 ? -1 : (x >= size ? 1 : 0));
    row = neighbour_row(chroma, x, y);
    return chroma ? chroma_intra[row][column] : luma_intra[row][column];
  endfunction

  // Every sample of a run of n from (x, y), along x or along y
  function automatic bit run_available(input bit chroma, input int x, input int y, input int n,
                                       input bit along_x, input bit intra);
    for (int k = 0; k < n; k++) begin
      if (!sample_available(chroma, along_x ? x + k : x, along_x ? y : y + k, intra)) return 0;
    end
    return 1;
  endfunction

  // Sample at a position relative to the current macroblock, or 0 outside the picture. Samples
  // of the macroblock itself come from its own rows, which are placed in the picture at the end.
  function automatic int luma_nb(input int x, input int y);
    int fx;
    int fy;
    if (x >= 0 && x < 16 && y >= 0 && y < 16) return cur_luma[y][x];
    fx = cur_mx * 16 + x;
    fy = neighbour_row(1'b0, x, y);
    if (fx < 0 || fy < 0 || fx >= width * 16 || fy >= height * 16) return 0;
    return pic_luma[fy][fx];
  endfunction

  function automatic int chroma_nb(input int c, input int x, input int y);
    int fx;
    int fy;
    fx = cur_mx * 8 + x;
    fy = neighbour_row(1'b1, x, y);
    if (fx < 0 || fy < 0 || fx >= width * 8 || fy >= height * 8) return 0;
    return pic_chroma[c][fy][fx];
  endfunction

  function automatic int clip(input int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  function automatic int random_residual();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 40) return 0;
    if (pick < 95) return $urandom_range(0, 40) - 20;
    return $urandom_range(0, 1200) - 600;
  endfunction

  // Luma4x4BlkIdx to position
  function automatic int block_x(input int b);
    return ((b >> 2) & 1) * 2 + (b & 1);
  endfunction

  function automatic int block_y(input int b);
    return ((b >> 3) & 1) * 2 + ((b >> 1) & 1);
  endfunction

  // Build one macroblock and its expected reconstruction
  task automatic make_mb(input int id, input int addr, input int slot, input bit pair_field,
                         input bit mb_conceal);
    mb_rec_t rec;
    mb_ctrl_t ctrl;
    rows_t pred_rows;
    rows_t resid_rows;
    rows_t expected;
    bit intra;
    bit left;
    bit left_upper;
    bit left_lower;
    bit top;
    bit corner;
    int pick;
    bit conceal;

    cur_addr = addr;
    if (mbaff) begin
      cur_mx = (addr / 2) % width;
      cur_pair_y = (addr / 2) / width;
      cur_bottom = addr % 2 == 1;
      cur_my = cur_pair_y * 2 + int'(cur_bottom);
    end else begin
      cur_mx = addr % width;
      cur_my = addr / width;
      cur_pair_y = 0;
      cur_bottom = 1'b0;
    end
    rec = mb_rec_t'({8{$urandom()}});
    rec.kind = REC_MB;
    rec.mb_addr = 16'(addr);
    rec.mb_x = 8'(cur_mx);
    rec.mb_y = 8'(cur_my);
    pick = $urandom_range(0, 99);
    if (pick < 25) rec.mb_class = MB_I4X4;
    else if (pick < 40) rec.mb_class = MB_I8X8;
    else if (pick < 60) rec.mb_class = MB_I16X16;
    else if (pick < 85) rec.mb_class = MB_INTER;
    else if (pick < 92) rec.mb_class = MB_P_SKIP;
    else rec.mb_class = MB_IPCM;
    if (pcm_percent > 0 && $urandom_range(0, 99) < pcm_percent) rec.mb_class = MB_IPCM;
    conceal = rec.mb_class == MB_I16X16 && $urandom_range(0, 4) == 0;

    // Concealed macroblocks are frame macroblocks; rec.field is then left random
    if (mbaff) begin
      conceal = mb_conceal;
      if (conceal) begin
        rec.mb_class = MB_I16X16;
      end else begin
        rec.field = pair_field;
        rec.emap = EMAP_DECODED;
      end
    end
    cur_field = mbaff && !conceal && rec.field;
    if (!mbaff) cur_pair_field = 1'b0;
    else if (!cur_bottom) cur_pair_field = cur_field;
    if (cur_field) field_checked++;
    intra = rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16, MB_IPCM};

    left = run_available(1'b0, -1, 0, 16, 1'b0, intra);
    top = run_available(1'b0, 0, -1, 16, 1'b1, intra);
    corner = sample_available(1'b0, -1, -1, intra);

    // Count the intra readers of mixed pairs, to the right and, through the line buffer, below
    if (mbaff && pair_mix > 0 && intra) begin
      if (left && pair_kind[cur_pair_y][cur_mx-1] >= 0) right_reads[pair_kind[cur_pair_y][cur_mx-1]]++;
      if (top && (cur_field || !cur_bottom) && pair_kind[cur_pair_y-1][cur_mx] >= 0) begin
        below_reads[pair_kind[cur_pair_y-1][cur_mx]][cur_field && !cur_bottom]++;
      end
    end

    // Residual, zero for skipped and PCM macroblocks
    foreach (resid_rows[r, c]) begin
      resid_rows[r][c] = (conceal || rec.mb_class inside {MB_P_SKIP, MB_IPCM}) ? 0 : random_residual();
      pred_rows[r][c] = $urandom_range(0, 255);
    end

    // Luma
    if (rec.mb_class == MB_I4X4) begin
      for (int b = 0; b < 16; b++) begin
        int bx;
        int by;
        int x0;
        int y0;
        int nb[13];
        int out[16];
        int avail;
        bit bl;
        bit bt;
        bit bc;
        bit br;
        int modes[$];
        bx = block_x(b);
        by = block_y(b);
        x0 = bx * 4;
        y0 = by * 4;
        bl = bx > 0 || run_available(1'b0, -1, y0, 4, 1'b0, intra);
        bt = by > 0 || run_available(1'b0, x0, -1, 4, 1'b1, intra);
        bc = (bx > 0 && by > 0) || sample_available(1'b0, x0 - 1, y0 - 1, intra);
        if (by == 0) br = run_available(1'b0, x0 + 4, -1, 4, 1'b1, intra);
        else br = bx < 3 && ((by - 1) / 2 * 8 + (bx + 1) / 2 * 4 + (by - 1) % 2 * 2 + (bx + 1) % 2) < b;
        avail = (bl ? AVAIL_LEFT : 0) | (bt ? AVAIL_TOP : 0) | (br ? AVAIL_TOP_RIGHT : 0) |
            (bc ? AVAIL_TOP_LEFT : 0);
        nb[0] = luma_nb(x0 - 1, y0 - 1);
        for (int k = 0; k < 8; k++) nb[1+k] = luma_nb(x0 + k, y0 - 1);
        for (int k = 0; k < 4; k++) nb[9+k] = luma_nb(x0 - 1, y0 + k);
        if (!br) for (int k = 4; k < 8; k++) nb[1+k] = nb[4];
        modes.push_back(2);
        if (bt) begin
          modes.push_back(0);
          modes.push_back(3);
          modes.push_back(7);
        end
        if (bl) begin
          modes.push_back(1);
          modes.push_back(8);
        end
        if (bl && bt && bc) begin
          modes.push_back(4);
          modes.push_back(5);
          modes.push_back(6);
        end
        rec.intra_modes[b] = 4'(modes[$urandom_range(0, modes.size() - 1)]);
        ntv_intra_4x4(int'(rec.intra_modes[b]), nb, avail, out);
        for (int k = 0; k < 16; k++) begin
          int value;
          value = clip(out[k] + resid_rows[y0+k/4][x0+k%4]);
          cur_luma[y0+k/4][x0+k%4] = value;
          expected[y0+k/4][x0+k%4] = value;
        end
      end
    end else if (rec.mb_class == MB_I8X8) begin
      for (int b = 0; b < 4; b++) begin
        int bx;
        int by;
        int x0;
        int y0;
        int nb[25];
        int out[64];
        int avail;
        bit bl;
        bit bt;
        bit bc;
        bit br;
        int modes[$];
        bx = b % 2;
        by = b / 2;
        x0 = bx * 8;
        y0 = by * 8;
        bl = bx > 0 || run_available(1'b0, -1, y0, 8, 1'b0, intra);
        bt = by > 0 || run_available(1'b0, x0, -1, 8, 1'b1, intra);
        bc = (bx > 0 && by > 0) || sample_available(1'b0, x0 - 1, y0 - 1, intra);
        if (by == 0) br = run_available(1'b0, x0 + 8, -1, 8, 1'b1, intra);
        else br = bx == 0;
        avail = (bl ? AVAIL_LEFT : 0) | (bt ? AVAIL_TOP : 0) | (br ? AVAIL_TOP_RIGHT : 0) |
            (bc ? AVAIL_TOP_LEFT : 0);
        nb[0] = luma_nb(x0 - 1, y0 - 1);
        for (int k = 0; k < 16; k++) nb[1+k] = luma_nb(x0 + k, y0 - 1);
        for (int k = 0; k < 8; k++) nb[17+k] = luma_nb(x0 - 1, y0 + k);
        modes.push_back(2);
        if (bt) begin
          modes.push_back(0);
          modes.push_back(3);
          modes.push_back(7);
        end
        if (bl) begin
          modes.push_back(1);
          modes.push_back(8);
        end
        if (bl && bt && bc) begin
          modes.push_back(4);
          modes.push_back(5);
          modes.push_back(6);
        end
        pick = modes[$urandom_range(0, modes.size() - 1)];
        for (int k = 0; k < 4; k++) rec.intra_modes[4*b+k] = 4'(pick);
        ntv_intra_8x8(pick, nb, avail, out);
        for (int k = 0; k < 64; k++) begin
          int value;
          value = clip(out[k] + resid_rows[y0+k/8][x0+k%8]);
          cur_luma[y0+k/8][x0+k%8] = value;
          expected[y0+k/8][x0+k%8] = value;
        end
      end
    end else if (rec.mb_class == MB_I16X16) begin
      int topv[16];
      int leftv[16];
      int out[256];
      int modes[$];
      for (int k = 0; k < 16; k++) begin
        topv[k] = luma_nb(k, -1);
        leftv[k] = luma_nb(-1, k);
      end
      modes.push_back(2);
      if (top) modes.push_back(0);
      if (left) modes.push_back(1);
      if (top && left && corner) modes.push_back(3);
      rec.intra16_mode = conceal ? 2'd2 : 2'(modes[$urandom_range(0, modes.size() - 1)]);
      ntv_intra_16x16(int'(rec.intra16_mode), topv, leftv, luma_nb(-1, -1),
                      (left ? AVAIL_LEFT : 0) | (top ? AVAIL_TOP : 0) | (corner ? AVAIL_TOP_LEFT : 0),
                      out);
      for (int k = 0; k < 256; k++) expected[k/16][k%16] = clip(out[k] + resid_rows[k/16][k%16]);
    end else if (rec.mb_class == MB_IPCM) begin
      for (int r = 0; r < 24; r++) for (int c = 0; c < 16; c++) expected[r][c] = $urandom_range(0, 255);
    end else begin
      for (int r = 0; r < 16; r++) for (int c = 0; c < 16; c++) expected[r][c] = clip(pred_rows[r][c] + resid_rows[r][c]);
    end

    // Chroma: DC takes the left samples of each block row on their own (H.264 8.3.4.1)
    left_upper = run_available(1'b1, -1, 0, 4, 1'b0, intra);
    left_lower = run_available(1'b1, -1, 4, 4, 1'b0, intra);
    top = run_available(1'b1, 0, -1, 8, 1'b1, intra);
    corner = sample_available(1'b1, -1, -1, intra);
    if (intra && rec.mb_class != MB_IPCM) begin
      int modes[$];
      modes.push_back(0);
      if (left_upper && left_lower) modes.push_back(1);
      if (top) modes.push_back(2);
      if (top && left_upper && left_lower && corner) modes.push_back(3);
      rec.intra_chroma_mode = conceal ? 2'd0 : 2'(modes[$urandom_range(0, modes.size() - 1)]);
    end
    for (int c = 0; c < 2; c++) begin
      if (monochrome) begin
        for (int r = 0; r < 8; r++) for (int x = 0; x < 8; x++) expected[16+r][c*8+x] = 128;
      end else if (intra && rec.mb_class != MB_IPCM) begin
        int topv[8];
        int leftv[8];
        int upper[64];
        int lower[64];
        int avail;
        for (int k = 0; k < 8; k++) begin
          topv[k] = chroma_nb(c, k, -1);
          leftv[k] = chroma_nb(c, -1, k);
        end
        avail = (top ? AVAIL_TOP : 0) | (corner ? AVAIL_TOP_LEFT : 0);
        ntv_intra_chroma(int'(rec.intra_chroma_mode), topv, leftv, chroma_nb(c, -1, -1),
                         avail | (left_upper ? AVAIL_LEFT : 0), upper);
        ntv_intra_chroma(int'(rec.intra_chroma_mode), topv, leftv, chroma_nb(c, -1, -1),
                         avail | (left_lower ? AVAIL_LEFT : 0), lower);
        for (int k = 0; k < 64; k++) begin
          expected[16+k/8][c*8+k%8] = clip((k < 32 ? upper[k] : lower[k]) + resid_rows[16+k/8][c*8+k%8]);
        end
      end else if (!intra) begin
        for (int r = 0; r < 8; r++) for (int x = 0; x < 8; x++) expected[16+r][c*8+x] = clip(pred_rows[16+r][c*8+x] + resid_rows[16+r][c*8+x]);
      end
    end

    // PCM words: luma raster, then Cb, then Cr
    if (rec.mb_class == MB_IPCM) begin
      logic [11:0][255:0] words;
      for (int w = 0; w < 12; w++) begin
        logic [255:0] word;
        for (int b = 0; b < 32; b++) begin
          int k;
          k = w * 32 + b;
          if (k < 256) word[b*8+:8] = 8'(expected[k/16][k%16]);
          else if (k < 320) word[b*8+:8] = 8'(expected[16+(k-256)/8][(k-256)%8]);
          else word[b*8+:8] = 8'(expected[16+(k-320)/8][8+(k-320)%8]);
        end
        words[w] = word;
      end
      mb_pcm[id] = words;
      if (monochrome) for (int r = 16; r < 24; r++) for (int c = 0; c < 16; c++) expected[r][c] = 128;
    end

    // Keep the picture as ntv_dbf places it and the writer of every line for later neighbors
    for (int r = 0; r < 16; r++) begin
      for (int c = 0; c < 16; c++) pic_luma[luma_place(r)][cur_mx*16+c] = expected[r][c];
      luma_intra[luma_place(r)][cur_mx] = intra;
    end
    for (int r = 0; r < 8; r++) begin
      for (int c = 0; c < 8; c++) begin
        pic_chroma[0][chroma_place(r)][cur_mx*8+c] = expected[16+r][c];
        pic_chroma[1][chroma_place(r)][cur_mx*8+c] = expected[16+r][8+c];
      end
      chroma_intra[chroma_place(r)][cur_mx] = intra;
    end

    // Classify the pair once its bottom macroblock is built
    if (mbaff && !cur_bottom) begin
      top_conceal = conceal;
      top_field_bit = rec.field;
    end else if (mbaff) begin
      int kind;
      kind = -1;
      if (!top_conceal && conceal) kind = top_field_bit ? 0 : 1;
      else if (top_conceal && conceal) kind = 2;
      else if (top_conceal) kind = rec.field ? 3 : 4;
      pair_kind[cur_pair_y][cur_mx] = kind;
      if (kind >= 0) mix_count[kind]++;
    end

    // Count the modes of field macroblocks
    if (cur_field && rec.mb_class == MB_I4X4) for (int b = 0; b < 16; b++) field_modes[0][rec.intra_modes[b]] = 1'b1;
    if (cur_field && rec.mb_class == MB_I8X8) for (int b = 0; b < 16; b++) field_modes[1][rec.intra_modes[b]] = 1'b1;
    if (cur_field && rec.mb_class == MB_I16X16) field_modes[2][rec.intra16_mode] = 1'b1;
    if (cur_field && intra && rec.mb_class != MB_IPCM && !monochrome) field_modes[3][rec.intra_chroma_mode] = 1'b1;

    ctrl = '0;
    ctrl.slice_slot = 3'(slot);
    ctrl.conceal = conceal ? CONCEAL_SPATIAL : CONCEAL_NONE;
    if (conceal) rec.emap = EMAP_CONCEALED;
    ctrl.rec = rec;
    mb_ctrl[id] = ctrl;
    mb_pred[id] = pred_rows;
    mb_resid[id] = resid_rows;
    mb_expected[id] = expected;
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

  // Write the residual of step 3 and the prediction of step 4 for this step
  task automatic write_buffers();
    int resid_id;
    int pred_id;
    resid_id = step_id[3];
    pred_id = step_id[4];
    for (int r = 0; r < 24; r++) begin
      resid.wr_en = resid_id >= 0;
      resid.wr_addr = 5'(r);
      resid.wr_bank = expect_bank[0];
      pred.wr_en = pred_id >= 0;
      pred.wr_addr = 5'(r);
      pred.wr_bank = expect_bank[0];
      for (int c = 0; c < 16; c++) begin
        resid.wr_data[c*16+:16] = resid_id >= 0 ? 16'(mb_resid[resid_id][r][c]) : 16'h0;
        pred.wr_data[c*8+:8] = pred_id >= 0 ? 8'(mb_pred[pred_id][r][c]) : 8'h0;
      end
      @(negedge clk);
    end
    resid.wr_en = 1'b0;
    pred.wr_en = 1'b0;
  endtask

  // Compare the rows of the macroblock that leaves step 5
  task automatic check_step5();
    int id;
    int bad;
    int cls;
    id = step_id[INTRA_STEP];
    if (id < 0) return;
    bad = 0;
    for (int r = 0; r < 24; r++) begin
      if (got_count[r] != 1) begin
        if (bad < 4) $display("ERROR: mb %0d row %0d written %0d times", id, r, got_count[r]);
        bad++;
        continue;
      end
      for (int c = 0; c < 16; c++) begin
        if (got[r][c] != mb_expected[id][r][c]) begin
          if (bad < 6) begin
            $display("ERROR: mb %0d (%0d,%0d) class %0d modes16 %0d chroma %0d row %0d col %0d got %0d expected %0d",
                     id, mb_ctrl[id].rec.mb_x, mb_ctrl[id].rec.mb_y, mb_ctrl[id].rec.mb_class,
                     mb_ctrl[id].rec.intra16_mode, mb_ctrl[id].rec.intra_chroma_mode, r, c,
                     got[r][c], mb_expected[id][r][c]);
          end
          bad++;
        end
      end
    end
    if (bad != 0) begin
      $display("ERROR: mb %0d addr %0d modes %h field %0d", id, mb_ctrl[id].rec.mb_addr,
               mb_ctrl[id].rec.intra_modes, mb_ctrl[id].rec.field);
      for (int r = 0; r < 16; r++) begin
        string line;
        line = $sformatf("row %2d:", r);
        for (int c = 0; c < 16; c++) line = {line, $sformatf(" %3d/%3d", got[r][c], mb_expected[id][r][c])};
        $display("%s", line);
      end
      errors++;
    end
    checked++;
    cls = int'(mb_ctrl[id].rec.mb_class);
    cycles_count[cls]++;
    cycles_sum[cls] += last_busy;
    if (last_busy > cycles_max[cls]) cycles_max[cls] = last_busy;
    mb_ctrl.delete(id);
    mb_pred.delete(id);
    mb_resid.delete(id);
    mb_expected.delete(id);
  endtask

  // Raise one pulse and move the steps
  task automatic pulse(input int staged_id);
    @(negedge clk);
    while (sync.intra_ready !== 1'b1) @(negedge clk);
    if (!tight) repeat ($urandom_range(0, 2)) @(negedge clk);
    check_step5();
    sync.intra_pulse = 1'b1;
    @(negedge clk);
    sync.intra_pulse = 1'b0;
    for (int s = INTRA_STEP; s > 0; s--) step_id[s] = step_id[s-1];
    step_id[0] = staged_id;
    sync.step_valid = {sync.step_valid[BE_STEPS-2:0], staged_id >= 0};
    sync.step_ctrl = {sync.step_ctrl[BE_STEPS-2:0], staged_id >= 0 ? mb_ctrl[staged_id] : mb_ctrl_t'(0)};
    expect_bank++;
    foreach (got_count[r]) got_count[r] = 0;
  endtask

  initial begin
    int slot;
    int next_id;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pics=%d", num_pics)) num_pics = 4;
    if (!$value$plusargs("mono=%d", monochrome_percent)) monochrome_percent = 0;
    if (!$value$plusargs("constrained=%d", constrained_percent)) constrained_percent = 30;
    if (!$value$plusargs("mbaff=%d", mbaff_percent)) mbaff_percent = 0;
    if (!$value$plusargs("field=%d", field_percent)) field_percent = 50;
    if (!$value$plusargs("reset_pic=%d", reset_pic)) reset_pic = -1;
    if (!$value$plusargs("flush_pic=%d", flush_pic)) flush_pic = -1;
    if (!$value$plusargs("width=%d", forced_width)) forced_width = 0;
    if (!$value$plusargs("pcm=%d", pcm_percent)) pcm_percent = 0;
    if (!$value$plusargs("pair_mix=%d", pair_mix)) pair_mix = 0;
    tight = $test$plusargs("tight");
    no_write_window = 1'b0;
    void'($urandom(seed));
    $display("tb_intra: seed %0d, %0d pictures", seed, num_pics);

    errors = 0;
    checked = 0;
    field_checked = 0;
    cycle = 0;
    expect_bank = 0;
    foreach (cycles_max[k]) begin
      cycles_max[k] = 0;
      cycles_sum[k] = 0;
      cycles_count[k] = 0;
    end
    foreach (step_id[s]) step_id[s] = -1;
    foreach (mix_count[k]) begin
      mix_count[k] = 0;
      right_reads[k] = 0;
      below_reads[k] = '{0, 0};
    end
    rst_n = 1'b0;
    sync.pic_start = 1'b0;
    sync.pic = '0;
    sync.intra_pulse = 1'b0;
    sync.step_valid = '0;
    sync.step_ctrl = '0;
    sync.flush = 1'b0;
    recbc.valid = 1'b0;
    recbc.kind = BC_PIC;
    recbc.index = '0;
    recbc.slice_slot = '0;
    recbc.data = '0;
    recbc.last = 1'b0;
    resid.wr_en = 1'b0;
    resid.wr_addr = '0;
    resid.wr_data = '0;
    resid.wr_bank = 1'b0;
    pred.wr_en = 1'b0;
    pred.wr_addr = '0;
    pred.wr_data = '0;
    pred.wr_bank = 1'b0;
    repeat (5) @(negedge clk);
    if (sync.intra_ready !== 1'b0) begin
      $display("ERROR: intra_ready high in reset");
      errors++;
    end
    rst_n = 1'b1;
    @(negedge clk);

    slot = 0;
    next_id = 0;
    for (int p = 0; p < num_pics; p++) begin
      pic_rec_t pic;
      int slice_left;
      int abandon_at;
      bit pair_field;
      bit pair_conceal;
      bit mb_conceal;
      width = $urandom_range(2, RANDOM_MAX_W);
      height = $urandom_range(2, MAX_H);
      if (forced_width > 0) begin
        width  = forced_width;
        height = 2;
      end
      monochrome = $urandom_range(0, 99) < monochrome_percent;
      mbaff = mbaff_percent > 0 && $urandom_range(0, 99) < mbaff_percent;
      if (mbaff) height = 2 * $urandom_range(1, MAX_H / 2);
      pic = '0;
      pic.kind = REC_PIC;
      pic.width_mbs = 9'(width);
      pic.height_mbs = 8'(height);
      pic.chroma_format = monochrome ? 2'd0 : 2'd1;
      pic.frame_mbs_only = !mbaff;
      pic.mbaff = mbaff;
      $display("tb_intra: picture %0d, %0dx%0d macroblocks%s%s", p, width, height,
               mbaff ? ", MBAFF" : "", monochrome ? ", monochrome" : "");

      // Picture start
      sync.pic = pic;
      sync.pic_start = 1'b1;
      send_word(BC_PIC, 0, 0, 256'(pic), 1'b1);
      sync.pic_start = 1'b0;

      slice_left = 0;
      abandon_at = (p == flush_pic || p == reset_pic) ? $urandom_range(1, width * height - 1) : -1;
      for (int addr = 0; addr < width * height; addr++) begin
        int id;
        if (addr == abandon_at) begin
          repeat ($urandom_range(0, 40)) @(negedge clk);
          if (p == flush_pic) begin
            $display("tb_intra: flush at macroblock %0d", addr);
            sync.flush = 1'b1;
            @(negedge clk);
            sync.flush = 1'b0;
          end else begin
            $display("tb_intra: reset at macroblock %0d", addr);
            rst_n = 1'b0;
            repeat (4) begin
              @(negedge clk);
              if (sync.intra_ready !== 1'b0) begin
                $display("ERROR: intra_ready high in reset");
                errors++;
              end
            end
            rst_n = 1'b1;
            expect_bank = 0;
          end
          sync.step_valid = '0;
          no_write_window = 1'b1;
          for (int k = 0; k <= INTRA_STEP; k++) begin
            if (step_id[k] >= 0) begin
              mb_ctrl.delete(step_id[k]);
              mb_pred.delete(step_id[k]);
              mb_resid.delete(step_id[k]);
              mb_expected.delete(step_id[k]);
            end
            step_id[k] = -1;
          end
          repeat (40) @(negedge clk);
          no_write_window = 1'b0;
          break;
        end
        if (slice_left <= 0 && (!mbaff || addr % 2 == 0)) begin
          slice_rec_t slice;
          slot = (slot + 1) % SLICE_SLOTS;
          slice_first = addr;
          slice_constrained = $urandom_range(0, 99) < constrained_percent;
          slice_left = $urandom_range(1, width * height);
          slice = slice_rec_t'({8{$urandom()}});
          slice.kind = REC_SLICE;
          slice.first_mb = 16'(addr);
          slice.constrained_intra = slice_constrained;
          write_buffers();
          send_word(BC_SLICE, 0, slot, 256'(slice), 1'b0);
          pulse(-1);
        end
        if (mbaff && addr % 2 == 0) begin
          pair_field = $urandom_range(0, 99) < field_percent;
          pair_conceal = $urandom_range(0, 9) == 0;
        end

        // Conceal each macroblock on its own to mix the kinds of a pair
        mb_conceal = pair_conceal;
        if (mbaff && pair_mix > 0) mb_conceal = $urandom_range(0, 99) < pair_mix;
        id = next_id++;
        make_mb(id, addr, slot, pair_field, mb_conceal);
        slice_left--;

        // Step traffic, then the staged macroblock's words, or both at once in a tight case
        if (!tight) write_buffers();
        fork
          if (tight) write_buffers();
          begin
            send_word(BC_MB_HEADER, 0, 0, 256'(mb_ctrl[id].rec), mb_ctrl[id].rec.mb_class != MB_IPCM);
            if (mb_ctrl[id].rec.mb_class == MB_IPCM) begin
              logic [11:0][255:0] words;
              words = mb_pcm[id];
              for (int w = 0; w < 12; w++) send_word(BC_MB_PCM, 1 + w, 0, words[w], w == 11);
            end
          end
        join
        pulse(id);
      end

      // Drain before the next picture
      for (int k = 0; k <= INTRA_STEP; k++) begin
        write_buffers();
        pulse(-1);
      end
      $display("tb_intra: %0d macroblocks checked, %0d with errors", checked, errors);
    end

    for (int k = 0; k < 8; k++) begin
      if (cycles_count[k] > 0) begin
        mb_class_e cls;
        cls = mb_class_e'(k);
        $display("tb_intra: %s cycles per macroblock: mean %0d, max %0d over %0d", cls.name(),
                 cycles_sum[k] / cycles_count[k], cycles_max[k], cycles_count[k]);
      end
    end
    $display("tb_intra: %0d field macroblocks of MBAFF pairs among them", field_checked);
    if (pair_mix > 0) begin
      string names[5];
      names = '{"a concealed bottom under a field top", "a concealed bottom under a frame top",
                "both macroblocks concealed", "a concealed top over a field bottom",
                "a concealed top over a frame bottom"};
      foreach (mix_count[k]) begin
        $display("tb_intra: pairs with %s: %0d, read by %0d intra macroblocks to the right, %0d below through line 31 and %0d through line 30",
                 names[k], mix_count[k], right_reads[k], below_reads[k][0], below_reads[k][1]);
        if (mix_count[k] == 0 || right_reads[k] == 0 || below_reads[k][0] == 0 || below_reads[k][1] == 0) begin
          $display("ERROR: pairs with %s were not drawn or not read to the right and below", names[k]);
          errors++;
        end
      end
    end
    if (field_checked > 0) begin
      int seen[4];
      foreach (field_modes[k, m]) seen[k] += int'(field_modes[k][m]);
      $display("tb_intra: modes seen in field macroblocks: 4x4 %0d of 9, 8x8 %0d of 9, 16x16 %0d of 4, chroma %0d of 4",
               seen[0], seen[1], seen[2], seen[3]);
    end
    $display("tb_intra: %0d macroblocks checked, %0d with errors", checked, errors);
    if (errors == 0 && checked > 0) $display("RESULT: PASS");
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
