// Intra prediction and reconstruction
module ntv_intra
  import ntv_pkg::*;
  import ntv_intra_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.intra sync,
    ntv_recbc_if.sink recbc,
    ntv_mbbuf_if.consumer pred,
    ntv_mbbuf_if.consumer resid,
    ntv_mbbuf_if.producer recon
);

  localparam int unsigned INTRA_STEP = 5;
  localparam int unsigned MB_ROWS = 24;
  localparam int unsigned BANKS = 2;
  localparam int unsigned RESID_ROW_W = 16 * 9;
  localparam int unsigned PCM_DEPTH = 256;
  localparam int unsigned PCM_PTR_W = $clog2(PCM_DEPTH);
  localparam int unsigned PCM_COUNT_W = 4;

  typedef enum logic [2:0] {
    S_IDLE,
    S_LOAD,
    S_SETUP,
    S_LUMA4,
    S_LUMA8,
    S_ROWS,
    S_WAIT,
    S_FINISH
  } state_e;

  typedef logic [PCM_COUNT_W-1:0] pcm_count_t;

  state_e state;
  logic ready_q;
  logic bank;

  // Slice facts by slot
  slice_rec_t slice_word;
  mb_addr_t [SLICE_SLOTS-1:0] slice_first_mb;
  logic [SLICE_SLOTS-1:0] slice_constrained;

  // Current macroblock
  mb_ctrl_t ctrl;
  mb_rec_t rec;
  logic mb_intra;
  logic field_mb;
  logic monochrome;
  logic [MB_COLS_W-1:0] width_mbs;

  // Buffers
  logic [RESID_ROW_W-1:0] resid_wr_row;
  logic [BANKS-1:0][RESID_ROW_W-1:0] resid_bank_data;
  logic signed [15:0][8:0] resid_rd_row;
  logic [BANKS-1:0][127:0] pred_bank_data;
  logic [127:0] pred_rd_data;
  logic read_bank;
  logic row_rd_en;
  logic row_valid;
  logic [4:0] row_index;
  logic [4:0] row_index_q;

  // PCM ring
  logic pcm_word;
  logic [PCM_PTR_W-1:0] pcm_wr_ptr;
  logic [PCM_PTR_W-1:0] pcm_rd_ptr;
  pcm_count_t pcm_incoming;
  pcm_count_t [INTRA_STEP:0] pcm_step_words;
  pcm_count_t pcm_count;
  logic pcm_rd_en;
  logic pcm_en;
  logic pcm_valid;
  logic pcm_done;
  logic [3:0] pcm_issued;
  logic [3:0] pcm_index;
  logic [3:0] pcm_index_q;
  logic [255:0] pcm_rd_data;

  // Load sequencing
  logic [4:0] load_step;
  logic loading;
  logic [4:0] rows_loaded;
  logic luma4_go;
  logic luma8_go;
  logic rows_go;

  // Neighbors
  logic [15:0][7:0] top_luma;
  logic [1:0][7:0][7:0] top_chroma;
  logic [7:0][7:0] right_luma;
  logic [15:0][7:0] left_luma;
  logic [1:0][7:0][7:0] left_chroma;
  pixel_t corner_luma;
  logic [1:0][7:0] corner_chroma;
  logic [15:0][7:0] right_luma_column;
  logic [1:0][7:0][7:0] right_chroma_column;
  logic [1:0] left_ok;
  logic left_line7_ok;
  logic top_ok;
  logic corner_ok;
  logic right_ok;

  // Residual and reconstruction of the macroblock
  logic signed [15:0][15:0][8:0] resid_luma;
  logic signed [7:0][15:0][8:0] resid_chroma;
  logic [15:0][15:0][7:0] recon_luma;
  logic [7:0][15:0][7:0] recon_chroma;

  // Intra 4x4 loop
  logic [3:0] block;
  logic block_phase;
  logic [12:0][7:0] gather_edge;
  logic gather_left;
  logic gather_top;
  logic [3:0] gather_mode;
  logic signed [15:0][8:0] gather_resid;
  logic [12:0][7:0] block_edge;
  logic block_left;
  logic block_top;
  logic [3:0] block_mode;
  logic signed [15:0][8:0] block_resid;
  logic [15:0][7:0] block_pred;

  // Intra 8x8 loop
  logic [1:0] block8;
  logic [1:0] phase8;
  logic [24:0][7:0] raw8;
  logic raw8_left;
  logic raw8_top;
  logic raw8_corner;
  logic [24:0][7:0] edge8;
  logic edge8_left;
  logic edge8_top;
  logic edge8_corner;
  logic [3:0] mode8;
  logic signed [63:0][8:0] resid8;
  logic [24:0][7:0] filtered8;
  logic [63:0][7:0] pred8;

  // Row engine and writer
  logic [4:0] row;
  logic [15:0][7:0] row_pred;
  logic [4:0] write_row;
  logic [MB_ROWS-1:0] row_final;
  logic write_now;

  assign sync.intra_ready = ready_q && rst_n;
  assign ctrl = sync.step_ctrl[INTRA_STEP];
  assign rec = ctrl.rec;
  assign width_mbs = sync.pic.width_mbs;

  // Slice facts
  assign slice_word = slice_rec_t'(recbc.data);

  always_ff @(posedge clk) begin
    if (rst_n && recbc.valid && recbc.kind == BC_SLICE && recbc.index == '0) begin
      slice_first_mb[recbc.slice_slot] <= slice_word.first_mb;
      slice_constrained[recbc.slice_slot] <= slice_word.constrained_intra;
    end
  end

  // Toggle the bank on every pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank <= 1'b0;
    end else if (sync.intra_pulse) begin
      bank <= !bank;
    end
  end

  // Saturate the residual as it is written; the sum with any 8-bit prediction clips the same
  always_comb begin
    for (int x = 0; x < 16; x++) begin
      resid_wr_row[x*9+:9] = saturate_residual(resid.wr_data[x*16+:16]);
    end
  end

  // Residual banks by pulse parity. A macroblock is read two steps after it was written, so
  // ntv_itq writes the bank being read, always behind the rows already loaded.
  for (genvar k = 0; k < BANKS; k++) begin : g_resid_bank
    ntv_ram_1r1w #(
        .WIDTH(RESID_ROW_W),
        .DEPTH(MB_ROWS)
    ) u_resid_ram (
        .clk(clk),
        .wr_en(resid.wr_en && resid.wr_bank == 1'(k) && rst_n),
        .wr_addr(resid.wr_addr),
        .wr_data(resid_wr_row),
        .rd_en(row_rd_en && bank == 1'(k)),
        .rd_addr(row_index),
        .rd_data(resid_bank_data[k])
    );
  end

  // Prediction banks by pulse parity: ntv_inter writes one while the other is read
  for (genvar k = 0; k < BANKS; k++) begin : g_pred_bank
    logic write_here;

    assign write_here = pred.wr_en && pred.wr_bank == 1'(k) && rst_n;

    ntv_ram_sp #(
        .WIDTH(128),
        .DEPTH(MB_ROWS)
    ) u_pred_ram (
        .clk(clk),
        .en(write_here || (row_rd_en && bank != 1'(k))),
        .wr(write_here),
        .addr(write_here ? pred.wr_addr : row_index),
        .wr_data(pred.wr_data),
        .rd_data(pred_bank_data[k])
    );
  end

  // Select the banks that were read
  always_ff @(posedge clk) begin
    if (row_rd_en) begin
      read_bank <= bank;
    end
  end

  assign resid_rd_row = resid_bank_data[read_bank];
  assign pred_rd_data = pred_bank_data[!read_bank];

  // PCM words wait in a ring until their macroblock reaches this step
  assign pcm_word = rst_n && recbc.valid && recbc.kind == BC_MB_PCM;

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      pcm_wr_ptr <= '0;
      pcm_incoming <= '0;
      pcm_step_words <= '0;
    end else begin
      if (pcm_word) begin
        pcm_wr_ptr <= pcm_wr_ptr + 1'b1;
      end
      if (sync.intra_pulse) begin
        pcm_incoming   <= pcm_count_t'(pcm_word);
        pcm_step_words <= {pcm_step_words[INTRA_STEP-1:0], pcm_incoming};
      end else if (pcm_word) begin
        pcm_incoming <= pcm_incoming + 1'b1;
      end
    end
  end

  // One port: a broadcast word wins and the PCM read waits, at most twelve cycles
  assign pcm_en = pcm_word || pcm_rd_en;

  ntv_ram_sp #(
      .WIDTH(256),
      .DEPTH(PCM_DEPTH)
  ) u_pcm_ram (
      .clk(clk),
      .en(pcm_en),
      .wr(pcm_word),
      .addr(pcm_word ? pcm_wr_ptr : pcm_rd_ptr),
      .wr_data(recbc.data),
      .rd_data(pcm_rd_data)
  );

  // Sequence one macroblock
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      state <= S_IDLE;
      ready_q <= 1'b0;
      pcm_rd_ptr <= '0;
      pcm_count <= '0;
      block <= '0;
      block_phase <= 1'b0;
      block8 <= '0;
      phase8 <= '0;
      row <= '0;
    end else begin
      if (pcm_rd_en) begin
        pcm_rd_ptr <= pcm_rd_ptr + 1'b1;
      end
      case (state)
        S_IDLE: begin
          ready_q <= 1'b1;
          if (sync.intra_pulse && sync.step_valid[INTRA_STEP-1]) begin
            state <= S_LOAD;
            ready_q <= 1'b0;
            pcm_count <= pcm_step_words[INTRA_STEP-1];
          end
        end
        S_LOAD: begin
          if (load_step >= 5'd3) begin
            state <= S_SETUP;
          end
        end
        S_SETUP: begin
          block <= '0;
          block_phase <= 1'b0;
          block8 <= '0;
          phase8 <= '0;
          if (rec.mb_class == MB_I4X4) begin
            state <= S_LUMA4;
          end else if (rec.mb_class == MB_I8X8) begin
            state <= S_LUMA8;
          end else begin
            state <= S_ROWS;
            row   <= rec.mb_class == MB_I16X16 ? 5'd0 : 5'd16;
          end
        end
        S_LUMA4: begin
          if (luma4_go) begin
            block_phase <= !block_phase;
          end
          if (block_phase) begin
            block <= block + 1'b1;
            if (block == 4'd15) begin
              state <= S_ROWS;
              row   <= 5'd16;
            end
          end
        end
        S_LUMA8: begin
          if (luma8_go) begin
            phase8 <= phase8 == 2'd2 ? 2'd0 : phase8 + 2'd1;
          end
          if (phase8 == 2'd2) begin
            block8 <= block8 + 1'b1;
            if (block8 == 2'd3) begin
              state <= S_ROWS;
              row   <= 5'd16;
            end
          end
        end
        S_ROWS: begin
          if (rows_go) begin
            row <= row + 1'b1;
            if (row == 5'(MB_ROWS - 1)) begin
              state <= S_WAIT;
            end
          end
        end
        S_WAIT: begin
          if (write_row == 5'(MB_ROWS)) begin
            state <= S_FINISH;
          end
        end
        S_FINISH: begin
          state   <= S_IDLE;
          ready_q <= 1'b1;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Load rows from the pulse on; prediction starts on a block once its rows are in
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      loading <= 1'b0;
      load_step <= '0;
      rows_loaded <= '0;
    end else if (state == S_IDLE) begin
      loading <= sync.intra_pulse && sync.step_valid[INTRA_STEP-1];
      load_step <= '0;
      rows_loaded <= '0;
    end else begin
      if (loading) begin
        load_step <= load_step + 1'b1;
        if (load_step == 5'(MB_ROWS - 1)) begin
          loading <= 1'b0;
        end
      end
      if (row_valid) begin
        rows_loaded <= rows_loaded + 1'b1;
      end
    end
  end

  assign luma4_go = state == S_LUMA4 &&
      (block_phase || rows_loaded >= {1'b0, block[3], block[1], 2'b00} + 5'd4);
  assign luma8_go = state == S_LUMA8 && (phase8 != 2'd0 || rows_loaded >= {1'b0, block8[1], 3'b000} + 5'd8);
  assign rows_go = state == S_ROWS && rows_loaded > row && pcm_done;

  // Issue buffer reads while loading
  assign row_rd_en = loading && load_step < 5'(MB_ROWS);
  assign row_index = load_step;
  assign pcm_rd_en = state != S_IDLE && pcm_issued < pcm_count && !pcm_word;
  assign pcm_index = pcm_issued;
  assign pcm_done = pcm_issued == pcm_count && !pcm_valid;

  // Count PCM reads, which may trail the rows
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state == S_IDLE) begin
      pcm_issued <= '0;
    end else if (pcm_rd_en) begin
      pcm_issued <= pcm_issued + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      pcm_valid <= 1'b0;
    end else begin
      row_valid <= row_rd_en;
      pcm_valid <= pcm_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    row_index_q <= row_index;
    pcm_index_q <= pcm_index;
  end

  // Derive macroblock facts
  always_ff @(posedge clk) begin
    if (state == S_LOAD) begin
      mb_intra   <= rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16, MB_IPCM};
      monochrome <= sync.pic.chroma_format == 2'd0;
    end
  end

  // A concealed macroblock is always a frame macroblock
  assign field_mb = sync.pic.mbaff && rec.field && ctrl.conceal == CONCEAL_NONE &&
      rec.emap != EMAP_CONCEALED;

  // Neighbors of frame and field macroblocks
  ntv_intra_nbr u_nbr (
      .clk(clk),
      .rst_n(rst_n),
      .mbaff(sync.pic.mbaff),
      .width_mbs(width_mbs),
      .mb_addr(rec.mb_addr),
      .mb_x(rec.mb_x),
      .mb_y(rec.mb_y),
      .field_mb(field_mb),
      .mb_intra(mb_intra),
      .first_mb(slice_first_mb[ctrl.slice_slot]),
      .constrained(slice_constrained[ctrl.slice_slot]),
      .read_above(loading && load_step == 5'd0),
      .read_right(loading && load_step == 5'd1),
      .finish(state == S_FINISH),
      .last_luma_rows(recon_luma[15:14]),
      .last_chroma_rows(recon_chroma[7:6]),
      .right_luma_column(right_luma_column),
      .right_chroma_column(right_chroma_column),
      .top_luma(top_luma),
      .top_chroma(top_chroma),
      .top_right_luma(right_luma),
      .left_luma(left_luma),
      .left_chroma(left_chroma),
      .corner_luma(corner_luma),
      .corner_chroma(corner_chroma),
      .left_ok(left_ok),
      .left_line7_ok(left_line7_ok),
      .top_ok(top_ok),
      .right_ok(right_ok),
      .corner_ok(corner_ok)
  );

  // Take residual rows, reconstruct inter rows and place PCM samples
  always_ff @(posedge clk) begin
    if (row_valid) begin
      for (int x = 0; x < 16; x++) begin
        logic signed [8:0] value;
        value = resid_rd_row[x];
        if (!row_index_q[4]) begin
          resid_luma[row_index_q[3:0]][x] <= value;
          if (!mb_intra) begin
            recon_luma[row_index_q[3:0]][x] <= add_residual(pred_rd_data[x*8+:8], value);
          end
        end else begin
          resid_chroma[row_index_q[2:0]][x] <= value;
          if (!mb_intra) begin
            recon_chroma[row_index_q[2:0]][x] <= monochrome ? 8'd128 :
                add_residual(pred_rd_data[x*8+:8], value);
          end
        end
      end
    end
    if (pcm_valid) begin
      if (!pcm_index_q[3]) begin
        recon_luma[{pcm_index_q[2:0], 1'b0}] <= pcm_rd_data[127:0];
        recon_luma[{pcm_index_q[2:0], 1'b1}] <= pcm_rd_data[255:128];
      end else begin
        for (int r = 0; r < 4; r++) begin
          if (!pcm_index_q[1]) begin
            recon_chroma[{pcm_index_q[0], 2'(r)}][7:0] <= pcm_rd_data[r*64+:64];
          end else begin
            recon_chroma[{pcm_index_q[0], 2'(r)}][15:8] <= pcm_rd_data[r*64+:64];
          end
        end
      end
    end
    if (state == S_LUMA4 && block_phase) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          recon_luma[{block[3], block[1], 2'(y)}][{block[2], block[0], 2'(x)}] <=
              add_residual(block_pred[y*4+x], block_resid[y*4+x]);
        end
      end
    end
    if (state == S_LUMA8 && phase8 == 2'd2) begin
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          recon_luma[{block8[1], 3'(y)}][{block8[0], 3'(x)}] <=
              add_residual(pred8[y*8+x], resid8[y*8+x]);
        end
      end
    end
    if (rows_go) begin
      for (int x = 0; x < 16; x++) begin
        if (!row[4]) begin
          recon_luma[row[3:0]][x] <= add_residual(row_pred[x], resid_luma[row[3:0]][x]);
        end else if (monochrome) begin
          recon_chroma[row[2:0]][x] <= 8'd128;
        end else if (mb_intra && rec.mb_class != MB_IPCM) begin
          recon_chroma[row[2:0]][x] <= add_residual(row_pred[x], resid_chroma[row[2:0]][x]);
        end
      end
    end
  end

  // Gather the edge of one 4x4 block
  always_comb begin
    logic [1:0] bx;
    logic [1:0] by;
    logic [3:0] px;
    logic [3:0] py;
    logic right_valid;
    logic [3:0] right_block;
    logic [1:0] rx;
    logic [1:0] ry;
    bx = {block[2], block[0]};
    by = {block[3], block[1]};
    rx = bx + 2'd1;
    ry = by - 2'd1;
    right_block = {ry[1], rx[1], ry[0], rx[0]};
    px = {bx, 2'b00};
    py = {by, 2'b00};

    // Left column
    for (int y = 0; y < 4; y++) begin
      if (bx != 2'd0) begin
        gather_edge[3-y] = recon_luma[py+4'(y)][px-4'd1];
      end else begin
        gather_edge[3-y] = left_luma[py+4'(y)];
      end
    end

    // Corner
    if (bx != 2'd0 && by != 2'd0) begin
      gather_edge[4] = recon_luma[py-4'd1][px-4'd1];
    end else if (by != 2'd0) begin
      gather_edge[4] = left_luma[py-4'd1];
    end else if (bx != 2'd0) begin
      gather_edge[4] = top_luma[px-4'd1];
    end else begin
      gather_edge[4] = corner_luma;
    end

    // Top row and top right
    for (int x = 0; x < 4; x++) begin
      gather_edge[5+x] = (by != 2'd0) ? recon_luma[py-4'd1][px+4'(x)] : top_luma[px+4'(x)];
    end
    if (by != 2'd0) begin
      right_valid = bx != 2'd3 && right_block < block;
      for (int x = 0; x < 4; x++) begin
        gather_edge[9+x] = recon_luma[py-4'd1][{rx, 2'(x)}];
      end
    end else if (bx != 2'd3) begin
      right_valid = top_ok;
      for (int x = 0; x < 4; x++) begin
        gather_edge[9+x] = top_luma[{bx+2'd1, 2'(x)}];
      end
    end else begin
      right_valid = right_ok;
      for (int x = 0; x < 4; x++) begin
        gather_edge[9+x] = right_luma[x];
      end
    end
    if (!right_valid) begin
      for (int x = 0; x < 4; x++) begin
        gather_edge[9+x] = gather_edge[8];
      end
    end

    gather_left = bx != 2'd0 || left_ok[by[1]];
    gather_top  = by != 2'd0 || top_ok;
    gather_mode = rec.intra_modes[block];
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        gather_resid[y*4+x] = resid_luma[py+4'(y)][px+4'(x)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (luma4_go && !block_phase) begin
      block_edge  <= gather_edge;
      block_left  <= gather_left;
      block_top   <= gather_top;
      block_mode  <= gather_mode;
      block_resid <= gather_resid;
    end
  end

  assign block_pred = predict_4x4(block_mode, block_edge, block_left, block_top);

  // Gather the edge of one 8x8 block
  always_comb begin
    logic bx;
    logic by;
    logic [3:0] px;
    logic [3:0] py;
    logic right_valid;
    bx = block8[0];
    by = block8[1];
    px = {bx, 3'b000};
    py = {by, 3'b000};
    for (int y = 0; y < 8; y++) begin
      raw8[7-y] = bx ? recon_luma[py+4'(y)][px-4'd1] : left_luma[py+4'(y)];
    end
    if (bx && by) begin
      raw8[8] = recon_luma[py-4'd1][px-4'd1];
    end else if (by) begin
      raw8[8] = left_luma[py-4'd1];
    end else if (bx) begin
      raw8[8] = top_luma[px-4'd1];
    end else begin
      raw8[8] = corner_luma;
    end
    for (int x = 0; x < 8; x++) begin
      raw8[9+x] = by ? recon_luma[py-4'd1][px+4'(x)] : top_luma[px+4'(x)];
      if (by) begin
        raw8[17+x] = recon_luma[4'd7][4'(8+x)];
      end else if (!bx) begin
        raw8[17+x] = top_luma[4'(8+x)];
      end else begin
        raw8[17+x] = right_luma[x];
      end
    end
    if (by) begin
      right_valid = !bx;
    end else begin
      right_valid = bx ? right_ok : top_ok;
    end
    if (!right_valid) begin
      for (int x = 0; x < 8; x++) begin
        raw8[17+x] = raw8[16];
      end
    end
    raw8_left = bx || left_ok[by];
    raw8_top = by || top_ok;
    raw8_corner = (bx && by) || (by && !bx && left_line7_ok) || (bx && !by && top_ok) ||
        (!bx && !by && corner_ok);
  end

  // Register the edge, filter it, then predict
  always_ff @(posedge clk) begin
    if (luma8_go && phase8 == 2'd0) begin
      edge8 <= raw8;
      edge8_left <= raw8_left;
      edge8_top <= raw8_top;
      edge8_corner <= raw8_corner;
      mode8 <= rec.intra_modes[{block8, 2'b00}];
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          resid8[y*8+x] <= resid_luma[{block8[1], 3'(y)}][{block8[0], 3'(x)}];
        end
      end
    end
    if (state == S_LUMA8 && phase8 == 2'd1) begin
      filtered8 <= filter_8x8(edge8, edge8_left, edge8_top, edge8_corner);
    end
  end

  assign pred8 = predict_8x8(mode8, filtered8, edge8_left, edge8_top);

  // Intra 16x16 and chroma rows
  ntv_intra_rows u_rows (
      .clk(clk),
      .setup(state == S_SETUP),
      .luma_mode(rec.intra16_mode),
      .chroma_mode(rec.intra_chroma_mode),
      .left_valid(left_ok),
      .top_valid(top_ok),
      .top_luma(top_luma),
      .left_luma(left_luma),
      .corner_luma(corner_luma),
      .top_chroma(top_chroma),
      .left_chroma(left_chroma),
      .corner_chroma(corner_chroma),
      .row(row),
      .pred_row(row_pred)
  );

  // Mark rows final as they are reconstructed
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state == S_IDLE) begin
      row_final <= '0;
    end else begin
      if (row_valid && !mb_intra && !row_index_q[4]) begin
        row_final[row_index_q] <= 1'b1;
      end
      if (pcm_valid && !pcm_index_q[3]) begin
        row_final[{1'b0, pcm_index_q[2:0], 1'b0}] <= 1'b1;
        row_final[{1'b0, pcm_index_q[2:0], 1'b1}] <= 1'b1;
      end
      if (state == S_LUMA4 && block_phase && block[0] && block[2]) begin
        for (int r = 0; r < 4; r++) begin
          row_final[{1'b0, block[3], block[1], 2'(r)}] <= 1'b1;
        end
      end
      if (state == S_LUMA8 && phase8 == 2'd2 && block8[0]) begin
        for (int r = 0; r < 8; r++) begin
          row_final[{1'b0, block8[1], 3'(r)}] <= 1'b1;
        end
      end
      if (rows_go) begin
        row_final[row] <= 1'b1;
      end
    end
  end

  // Write each row once it is final, in order
  assign write_now = state != S_IDLE && write_row < 5'(MB_ROWS) && row_final[write_row];

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      recon.wr_en <= 1'b0;
      write_row   <= '0;
    end else begin
      recon.wr_en <= write_now;
      if (state == S_IDLE) begin
        write_row <= '0;
      end else if (write_now) begin
        write_row <= write_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    recon.wr_addr <= write_row;
    recon.wr_bank <= bank;
    recon.wr_data <= write_row[4] ? recon_chroma[write_row[2:0]] : recon_luma[write_row[3:0]];
  end

  // Right column for the neighbors
  always_comb begin
    for (int y = 0; y < 16; y++) begin
      right_luma_column[y] = recon_luma[y][15];
    end
    for (int y = 0; y < 8; y++) begin
      right_chroma_column[0][y] = recon_chroma[y][7];
      right_chroma_column[1][y] = recon_chroma[y][15];
    end
  end

  // Fields this stage does not use
  logic unused;
  assign unused = ^{ctrl, rec, slice_word, sync.pic_start};

endmodule
