// Inter prediction
module ntv_inter
  import ntv_pkg::*;
  import ntv_inter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.inter sync,
    ntv_recbc_if.sink recbc,
    ntv_refwin_if.sink win,
    ntv_mbbuf_if.producer pred
);

  localparam int unsigned WIN_ROWS = 21;
  localparam int unsigned WIN_COLS = 24;
  localparam int unsigned BEAT_ROWS = 9;
  localparam int unsigned MB_ROWS = 24;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned PREDICTED = 2;
  localparam int unsigned INTER_STEP = 4;

  typedef logic [WIN_ROWS-1:0][WIN_COLS-1:0][7:0] window_t;

  typedef struct packed {
    logic chroma;
    logic list;
    logic [3:0] block;
    logic [1:0] width4;
    logic [1:0] height4;
    logic bi;
    logic [PARAM_INDEX_W-1:0] param_index;
    mv_t mv;
    logic last_of_mb;
  } win_info_t;

  // Block result on its way to the macroblock buffer
  typedef struct packed {
    logic chroma;
    logic list;
    logic bi;
    logic [PARAM_INDEX_W-1:0] param_index;
    logic window_last;
    logic [3:0] x;  // top left sample of the block within the macroblock
    logic [3:0] y;
    logic [2:0] width;
    logic [2:0] height;
  } block_info_t;

  // Window double buffer
  window_t [1:0] window;
  win_info_t [1:0] info;
  logic [1:0] full;
  logic fill_sel;
  logic [PARAM_INDEX_W-1:0] window_count;
  logic work_sel;

  // Block walk over the working window
  logic [1:0] block_x;
  logic [1:0] block_y;
  logic [1:0] blocks_x;
  logic [1:0] blocks_y;
  logic issue;
  logic issue_last;
  block_info_t issue_info;
  logic [3:0] part_x4;
  logic [3:0] part_y4;

  // Filter inputs and pipeline
  logic [8:0][8:0][7:0] luma_window;
  logic [4:0][4:0][1:0][7:0] chroma_window;
  logic [8:0][8:0][7:0] luma_window_q;
  logic [4:0][4:0][1:0][7:0] chroma_window_q;
  logic [1:0] luma_xfrac_q;
  logic [1:0] luma_yfrac_q;
  logic [2:0] chroma_xfrac_q;
  logic [2:0] chroma_yfrac_q;
  logic [3:0][3:0][7:0] luma_pred;
  logic [1:0][3:0][3:0][7:0] chroma_pred;
  logic [LATENCY-1:0] pipe_valid;
  block_info_t [LATENCY-1:0] pipe_info;

  // Macroblock prediction and list 0 copy for averaging
  logic [MB_ROWS-1:0][15:0][7:0] mirror;
  logic [MB_ROWS-1:0][15:0][7:0] list0;
  logic [MB_ROWS-1:0] dirty;
  logic [MB_ROWS-1:0] dirty_set;
  logic write_any;
  logic [4:0] write_row;

  // Step control
  logic ready;
  logic bank;
  logic accepting;
  logic windows_done;
  logic needs_windows;
  logic beat_take;
  mb_class_e step_class;

  assign step_class = sync.step_ctrl[INTER_STEP].rec.mb_class;

  // Field macroblocks of MBAFF frames weight by field; concealment reads frames
  logic field_mb;

  assign field_mb = sync.pic.mbaff && (sync.pic.structure == FIELD_FRAME)
      && sync.step_ctrl[INTER_STEP].rec.field
      && (sync.step_ctrl[INTER_STEP].conceal == CONCEAL_NONE);

  assign needs_windows = sync.step_valid[INTER_STEP]
      && (step_class inside {MB_INTER, MB_P_SKIP, MB_B_SKIP, MB_B_DIRECT});

  // Take beats of the current macroblock into the free window buffer
  assign beat_take = win.valid && win.ready;
  assign win.ready = rst_n && accepting && !full[fill_sel];

  // A beat starts at row 0, 9 or 18, so each window row has exactly one beat row
  always_ff @(posedge clk) begin
    if (beat_take) begin
      for (int r = 0; r < WIN_ROWS; r++) begin
        if (win.row == 5'(BEAT_ROWS * (r / BEAT_ROWS))) begin
          window[fill_sel][r] <= win.samples[r%BEAT_ROWS];
        end
      end
      info[fill_sel].chroma <= win.chroma;
      info[fill_sel].list <= win.list;
      info[fill_sel].block <= win.block;
      info[fill_sel].width4 <= win.width4;
      info[fill_sel].height4 <= win.height4;
      info[fill_sel].bi <= win.list && (win.pred_flags == 2'b11);
      if (win.row == '0) begin
        info[fill_sel].param_index <= window_count;
      end
      info[fill_sel].mv <= win.mv;
      info[fill_sel].last_of_mb <= win.last_of_mb;
    end
  end

  // Walk 4x4 blocks of the working window, one per cycle
  assign blocks_x = info[work_sel].chroma ? 2'(info[work_sel].width4 >> 1) : info[work_sel].width4;
  assign blocks_y = info[work_sel].chroma ? 2'(info[work_sel].height4 >> 1) : info[work_sel].height4;
  assign issue = full[work_sel];
  assign issue_last = (block_x == blocks_x) && (block_y == blocks_y);

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      full <= '0;
      fill_sel <= 1'b0;
      work_sel <= 1'b0;
      block_x <= '0;
      block_y <= '0;
    end else begin
      if (beat_take && win.last) begin
        full[fill_sel] <= 1'b1;
        fill_sel <= !fill_sel;
      end
      if (issue) begin
        if (issue_last) begin
          full[work_sel] <= 1'b0;
          work_sel <= !work_sel;
          block_x <= '0;
          block_y <= '0;
        end else if (block_x == blocks_x) begin
          block_x <= '0;
          block_y <= block_y + 1'b1;
        end else begin
          block_x <= block_x + 1'b1;
        end
      end
    end
  end

  // Partition origin from its first 4x4 block
  assign part_x4 = {2'b00, info[work_sel].block[2], info[work_sel].block[0]};
  assign part_y4 = {2'b00, info[work_sel].block[3], info[work_sel].block[1]};

  always_comb begin
    issue_info.chroma = info[work_sel].chroma;
    issue_info.list = info[work_sel].list;
    issue_info.bi = info[work_sel].bi;
    issue_info.param_index = info[work_sel].param_index;
    issue_info.window_last = issue_last;
    if (info[work_sel].chroma) begin
      issue_info.x = 4'(2 * part_x4) + 4'(4 * block_x);
      issue_info.y = 4'(2 * part_y4) + 4'(4 * block_y);
      issue_info.width = (info[work_sel].width4 == 2'd0) ? 3'd2 : 3'd4;
      issue_info.height = (info[work_sel].height4 == 2'd0) ? 3'd2 : 3'd4;
    end else begin
      issue_info.x = 4'(4 * part_x4) + 4'(4 * block_x);
      issue_info.y = 4'(4 * part_y4) + 4'(4 * block_y);
      issue_info.width = 3'd4;
      issue_info.height = 3'd4;
    end
  end

  // Cut the block's sub-window out of the working window
  always_comb begin
    for (int r = 0; r < 9; r++) begin
      for (int c = 0; c < 9; c++) begin
        luma_window[r][c] = window[work_sel][4*block_y+r][4*block_x+c];
      end
    end
    for (int r = 0; r < 5; r++) begin
      for (int c = 0; c < 5; c++) begin
        chroma_window[r][c][0] = window[work_sel][4*block_y+r][8*block_x+2*c];
        chroma_window[r][c][1] = window[work_sel][4*block_y+r][8*block_x+2*c+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    luma_window_q <= luma_window;
    chroma_window_q <= chroma_window;
    luma_xfrac_q <= info[work_sel].mv.x[1:0];
    luma_yfrac_q <= info[work_sel].mv.y[1:0];
    chroma_xfrac_q <= info[work_sel].mv.x[2:0];
    chroma_yfrac_q <= info[work_sel].mv.y[2:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LATENCY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_info <= {pipe_info[LATENCY-2:0], issue_info};
  end

  ntv_inter_luma u_luma (
      .clk(clk),
      .window(luma_window_q),
      .xfrac(luma_xfrac_q),
      .yfrac(luma_yfrac_q),
      .pred(luma_pred)
  );

  ntv_inter_chroma u_chroma (
      .clk(clk),
      .window(chroma_window_q),
      .xfrac(chroma_xfrac_q),
      .yfrac(chroma_yfrac_q),
      .pred(chroma_pred)
  );

  // Window weights, prepared from the first beat while the window fills
  logic weight_valid;
  logic [PARAM_INDEX_W-1:0] weight_index;
  window_weight_t weight_new;
  window_weight_t [PARAM_SLOTS-1:0] weight_ring;
  logic first_beat;

  assign first_beat = beat_take && (win.row == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      window_count <= '0;
    end else if (first_beat) begin
      window_count <= window_count + 1'b1;
    end
  end

  ntv_inter_wprep u_wprep (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sync.flush),
      .pic(sync.pic),
      .recbc(recbc),
      .req_valid(first_beat),
      .req_slot(sync.step_ctrl[INTER_STEP].slice_slot),
      .req_conceal(sync.step_ctrl[INTER_STEP].conceal != CONCEAL_NONE),
      .req_field(field_mb),
      .req_bottom(sync.step_ctrl[INTER_STEP].rec.mb_y[0]),
      .req_chroma(win.chroma),
      .req_list(win.list),
      .req_pred_flags(win.pred_flags),
      .req_ref_idx(win.ref_idx),
      .req_index(window_count),
      .out_valid(weight_valid),
      .out_index(weight_index),
      .out_weight(weight_new)
  );

  // Blocks of the predicted stage
  block_info_t done_info;
  logic done_valid;
  block_info_t write_info;
  logic write_valid;

  assign done_valid  = pipe_valid[PREDICTED];
  assign done_info   = pipe_info[PREDICTED];
  assign write_valid = pipe_valid[LATENCY-1];
  assign write_info  = pipe_info[LATENCY-1];

  always_ff @(posedge clk) begin
    if (weight_valid) begin
      weight_ring[weight_index] <= weight_new;
    end
  end

  // Chroma blocks sit on the 2x2 grid of their plane
  function automatic logic chroma_hit(input logic [1:0] pair, input logic [2:0] size,
                                      input logic [2:0] position);
    logic [3:0] offset;
    offset = {1'b0, position} - {1'b0, pair, 1'b0};
    return offset < {1'b0, size};
  endfunction

  function automatic logic [1:0] chroma_lane(input logic pair_low, input logic [1:0] position);
    return position - {pair_low, 1'b0};
  endfunction

  // Rows and columns of the list 0 copy under a chroma block; lanes outside a small block wrap
  logic [3:0][2:0] done_row;
  logic [3:0][2:0] done_column;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      done_row[k] = {done_info.y[2:1], 1'b0} + 3'(k);
      done_column[k] = {done_info.x[2:1], 1'b0} + 3'(k);
    end
  end

  // Gather the lanes, luma or Cb in 0 to 15 and Cr in 16 to 31, with the list 0 copy for bi-prediction
  logic [LANES-1:0][7:0] own_lane;
  logic [LANES-1:0][7:0] other_lane;
  logic [LANES-1:0][7:0] weighted;

  always_comb begin
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        if (!done_info.chroma) begin
          own_lane[4*y+x] = luma_pred[y][x];
          own_lane[16+4*y+x] = luma_pred[y][x];
          other_lane[4*y+x] = list0[{done_info.y[3:2], 2'(y)}][{done_info.x[3:2], 2'(x)}];
          other_lane[16+4*y+x] = other_lane[4*y+x];
        end else begin
          // Lanes outside a small chroma block wrap inside the plane and are never written
          for (int c = 0; c < 2; c++) begin
            own_lane[16*c+4*y+x]   = chroma_pred[c][y][x];
            other_lane[16*c+4*y+x] = list0[{2'b10, done_row[y]}][{1'(c), done_column[x]}];
          end
        end
        if (!done_info.bi) begin
          other_lane[4*y+x] = '0;
          other_lane[16+4*y+x] = '0;
        end
      end
    end
  end

  ntv_inter_weight u_weight (
      .clk(clk),
      .own(own_lane),
      .other(other_lane),
      .weight(weight_ring[done_info.param_index]),
      .result(weighted)
  );

  // Place a result: a luma block on its 4x4 tile, a chroma block on the 2x2 grid of its plane
  logic [7:0] done_rows;
  logic [7:0] done_columns;
  logic [7:0] write_rows;
  logic [7:0] write_columns;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      done_rows[k] = chroma_hit(done_info.y[2:1], done_info.height, 3'(k));
      done_columns[k] = chroma_hit(done_info.x[2:1], done_info.width, 3'(k));
      write_rows[k] = chroma_hit(write_info.y[2:1], write_info.height, 3'(k));
      write_columns[k] = chroma_hit(write_info.x[2:1], write_info.width, 3'(k));
    end
  end

  // Keep the list 0 prediction unweighted for a list 1 block that follows
  always_ff @(posedge clk) begin
    if (done_valid && !done_info.list) begin
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 16; c++) begin
          if (!done_info.chroma && done_info.y[3:2] == 2'(r / 4) &&
              done_info.x[3:2] == 2'(c / 4)) begin
            list0[r][c] <= luma_pred[r%4][c%4];
          end
        end
      end
      for (int r = 0; r < 8; r++) begin
        for (int c = 0; c < 16; c++) begin
          if (done_info.chroma && done_rows[r] && done_columns[c%8]) begin
            list0[16+r][c] <= chroma_pred[c/8][chroma_lane(done_info.y[1], 2'(r))][
                chroma_lane(done_info.x[1], 2'(c))];
          end
        end
      end
    end
  end

  // Write weighted samples into the macroblock image
  always_ff @(posedge clk) begin
    if (write_valid) begin
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 16; c++) begin
          if (!write_info.chroma && write_info.y[3:2] == 2'(r / 4) &&
              write_info.x[3:2] == 2'(c / 4)) begin
            mirror[r][c] <= weighted[4*(r%4)+c%4];
          end
        end
      end
      for (int r = 0; r < 8; r++) begin
        for (int c = 0; c < 16; c++) begin
          if (write_info.chroma && write_rows[r] && write_columns[c%8]) begin
            mirror[16+r][c] <= weighted[{
              1'(c/8), chroma_lane(write_info.y[1], 2'(r)), chroma_lane(write_info.x[1], 2'(c))
            }];
          end
        end
      end
    end
  end

  // Rows of a list 1 block are written at once. Rows of a list 0 block wait, because a
  // list 1 block usually replaces them, and are flushed when the last window is done.
  logic [MB_ROWS-1:0] block_rows;
  logic [MB_ROWS-1:0] held;
  logic drained;

  always_comb begin
    block_rows = '0;
    if (write_valid) begin
      for (int r = 0; r < 16; r++) begin
        if (!write_info.chroma && write_info.y[3:2] == 2'(r / 4)) begin
          block_rows[r] = 1'b1;
        end
      end
      for (int r = 0; r < 8; r++) begin
        if (write_info.chroma && write_rows[r]) begin
          block_rows[16+r] = 1'b1;
        end
      end
    end
  end

  assign drained   = windows_done && (full == '0) && (pipe_valid == '0);
  assign dirty_set = (write_info.list ? block_rows : '0) | (drained ? held : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || sync.inter_pulse) begin
      held <= '0;
    end else if (drained) begin
      held <= '0;
    end else begin
      held <= (held & ~(write_any ? (MB_ROWS'(1) << write_row) : '0))
          | (write_info.list ? '0 : block_rows);
    end
  end

  always_comb begin
    write_any = 1'b0;
    write_row = '0;
    for (int r = MB_ROWS - 1; r >= 0; r--) begin
      if (dirty[r]) begin
        write_any = 1'b1;
        write_row = 5'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      dirty <= '0;
    end else begin
      dirty <= (dirty & ~(write_any ? (MB_ROWS'(1) << write_row) : '0)) | dirty_set;
    end
  end

  assign pred.wr_en   = write_any;
  assign pred.wr_addr = write_row;
  assign pred.wr_data = mirror[write_row];
  assign pred.wr_bank = bank;

  // Windows of the macroblock in step 4 are taken until its last one
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      accepting <= 1'b0;
      windows_done <= 1'b0;
    end else if (sync.inter_pulse) begin
      accepting <= 1'b0;
      windows_done <= 1'b0;
    end else begin
      if (needs_windows && !windows_done && !accepting) begin
        accepting <= 1'b1;
      end
      if (beat_take && win.last_of_mb) begin
        accepting <= 1'b0;
        windows_done <= 1'b1;
      end
    end
  end

  // Ready once every block of the macroblock is in the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
      bank  <= 1'b0;
    end else if (sync.flush) begin
      ready <= 1'b1;
    end else if (sync.inter_pulse) begin
      ready <= 1'b0;
      bank  <= !bank;
    end else if (!needs_windows) begin
      ready <= 1'b1;
    end else if (drained && (held == '0) && (dirty == '0)) begin
      ready <= 1'b1;
    end
  end

  assign sync.inter_ready = rst_n && ready;

  // The window's reference indices reach the weights through the table read only
  logic unused;
  assign unused = ^{sync.pic_start, win.row[4:3], write_info.bi, write_info.param_index,
                    done_info.window_last,
                    write_info.window_last};

endmodule
