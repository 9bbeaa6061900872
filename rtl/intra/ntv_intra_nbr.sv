// Intra neighbours of frame and field macroblocks
module ntv_intra_nbr
  import ntv_pkg::*;
  import ntv_intra_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Picture and macroblock
    input logic mbaff,
    input logic [MB_COLS_W-1:0] width_mbs,
    input mb_addr_t mb_addr,
    input logic [MB_POS_W-1:0] mb_x,
    input logic [MB_POS_W-1:0] mb_y,
    input logic field_mb,
    input logic mb_intra,
    input mb_addr_t first_mb,
    input logic constrained,

    // Sequencing
    input logic read_above,
    input logic read_right,
    input logic finish,

    // Edges of the reconstructed macroblock
    input logic [1:0][15:0][7:0] last_luma_rows,
    input logic [1:0][15:0][7:0] last_chroma_rows,
    input logic [15:0][7:0] right_luma_column,
    input logic [1:0][7:0][7:0] right_chroma_column,

    // Neighbours in the rows of the current macroblock
    output logic [15:0][7:0] top_luma,
    output logic [1:0][7:0][7:0] top_chroma,
    output logic [7:0][7:0] top_right_luma,
    output logic [15:0][7:0] left_luma,
    output logic [1:0][7:0][7:0] left_chroma,
    output pixel_t corner_luma,
    output logic [1:0][7:0] corner_chroma,
    output logic [1:0] left_ok,
    output logic left_line7_ok,
    output logic top_ok,
    output logic right_ok,
    output logic corner_ok
);

  localparam int unsigned PAIR_ROWS = 32;
  localparam int unsigned PAIR_CHROMA_ROWS = 16;
  localparam int unsigned LANES = 2;

  // Line buffer entry: lane 0 is the last line above, lane 1 the line before it
  typedef struct packed {
    logic [LANES-1:0][15:0][7:0] chroma;
    logic [LANES-1:0][15:0][7:0] luma;
  } line_entry_t;

  localparam int unsigned LINE_W = $bits(line_entry_t);

  logic bottom;
  logic frame_bottom;
  logic lane;
  logic pair_end;

  // Line buffer port
  line_entry_t line_rd_data;
  line_entry_t line_wr_data;
  logic [LANES-1:0] line_rd_intra;
  logic [LANES-1:0] line_wr_intra;
  logic line_wr_en;
  logic line_en;
  logic [MB_POS_W-1:0] line_addr;
  logic above_valid;
  logic right_valid;

  // Pair to the left, by line of the pair
  logic [PAIR_ROWS-1:0][7:0] pair_luma;
  logic [1:0][PAIR_CHROMA_ROWS-1:0][7:0] pair_chroma;
  logic [1:0] pair_intra;
  logic pair_field;

  // Top macroblock of the current pair
  logic [15:0][7:0] upper_column_luma;
  logic [1:0][7:0][7:0] upper_column_chroma;
  logic [15:0][7:0] upper_row_luma;
  logic [15:0][7:0] upper_row_chroma;
  logic upper_intra;
  logic upper_field;

  // Corner samples above the left pair, per lane
  logic [LANES-1:0][7:0] corner_lane_luma;
  logic [LANES-1:0][1:0][7:0] corner_lane_chroma;
  logic [LANES-1:0] corner_lane_intra;
  logic [LANES-1:0][7:0] next_corner_luma;
  logic [LANES-1:0][1:0][7:0] next_corner_chroma;
  logic [LANES-1:0] next_corner_intra;

  // Holders of the neighbour samples
  logic [1:0] left_intra;
  logic line7_intra;
  logic top_intra;
  logic right_intra;
  logic corner_intra;

  // Pair availability
  logic pair_a;
  logic pair_b;
  logic pair_c;
  logic pair_d;

  // Place the macroblock in its pair
  assign bottom = mbaff && mb_addr[0];
  assign frame_bottom = bottom && !field_mb;
  assign lane = mbaff && field_mb && !bottom;
  assign pair_end = !mbaff || bottom;

  // Line buffer: the two last lines of the pair row above, unfiltered, per macroblock column
  assign line_wr_en = finish && pair_end;
  assign line_en = line_wr_en || read_above || read_right;

  // Share one port between the reads at load and the write at finish
  always_comb begin
    if (line_wr_en) begin
      line_addr = mb_x;
    end else if (read_right) begin
      line_addr = mb_x + 1'b1;
    end else begin
      line_addr = mb_x;
    end
  end

  // Take lines 30 and 31 by the kind of the pair, which its top macroblock decides
  always_comb begin
    line_wr_data = '0;
    line_wr_data.luma[0] = last_luma_rows[1];
    line_wr_data.chroma[0] = last_chroma_rows[1];
    line_wr_intra[0] = mb_intra;
    if (mbaff && upper_field) begin
      line_wr_data.luma[1] = upper_row_luma;
      line_wr_data.chroma[1] = upper_row_chroma;
      line_wr_intra[1] = upper_intra;
    end else begin
      line_wr_data.luma[1] = last_luma_rows[0];
      line_wr_data.chroma[1] = last_chroma_rows[0];
      line_wr_intra[1] = mb_intra;
    end
  end

  ntv_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(MAX_MB_COLS)
  ) u_line_ram (
      .clk(clk),
      .en(line_en),
      .wr(line_wr_en),
      .addr(line_addr),
      .wr_data(line_wr_data),
      .rd_data(line_rd_data)
  );

  // Keep the intra flags in flops beside the samples, so the sample word fills whole macros
  ntv_ram_sp #(
      .WIDTH(LANES),
      .DEPTH(MAX_MB_COLS)
  ) u_line_intra (
      .clk(clk),
      .en(line_en),
      .wr(line_wr_en),
      .addr(line_addr),
      .wr_data(line_wr_intra),
      .rd_data(line_rd_intra)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_valid <= 1'b0;
      right_valid <= 1'b0;
    end else begin
      above_valid <= read_above;
      right_valid <= read_right;
    end
  end

  // Take the line above; a bottom frame macroblock uses its own top macroblock instead
  always_ff @(posedge clk) begin
    if (above_valid) begin
      if (frame_bottom) begin
        top_luma   <= upper_row_luma;
        top_chroma <= upper_row_chroma;
        top_intra  <= upper_intra;
      end else begin
        top_luma   <= line_rd_data.luma[lane];
        top_chroma <= line_rd_data.chroma[lane];
        top_intra  <= line_rd_intra[lane];
      end
      for (int k = 0; k < LANES; k++) begin
        next_corner_luma[k] <= line_rd_data.luma[k][15];
        next_corner_chroma[k][0] <= line_rd_data.chroma[k][7];
        next_corner_chroma[k][1] <= line_rd_data.chroma[k][15];
        next_corner_intra[k] <= line_rd_intra[k];
      end
    end
    if (right_valid) begin
      top_right_luma <= line_rd_data.luma[lane][7:0];
      right_intra <= line_rd_intra[lane];
    end
  end

  // Take the left column and corner in the rows of the current macroblock
  always_ff @(posedge clk) begin
    if (read_above) begin
      for (int y = 0; y < 16; y++) begin
        if (!mbaff) begin
          left_luma[y] <= pair_luma[y];
        end else if (field_mb) begin
          left_luma[y] <= pair_luma[{4'(y), bottom}];
        end else begin
          left_luma[y] <= pair_luma[{bottom, 4'(y)}];
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < 8; y++) begin
          if (!mbaff) begin
            left_chroma[c][y] <= pair_chroma[c][y];
          end else if (field_mb) begin
            left_chroma[c][y] <= pair_chroma[c][{3'(y), bottom}];
          end else begin
            left_chroma[c][y] <= pair_chroma[c][{bottom, 3'(y)}];
          end
        end
      end

      // Holders of the upper and lower eight left lines
      if (!mbaff) begin
        left_intra <= {2{pair_intra[0]}};
      end else if (field_mb == pair_field) begin
        left_intra <= {2{pair_intra[bottom]}};
      end else if (field_mb) begin
        left_intra <= pair_intra;
      end else begin
        left_intra <= {2{&pair_intra}};
      end

      // Line 7 alone is the corner of 8x8 block 2; beside a field pair it is an odd line
      if (!mbaff) begin
        line7_intra <= pair_intra[0];
      end else if (field_mb == pair_field) begin
        line7_intra <= pair_intra[bottom];
      end else if (field_mb) begin
        line7_intra <= pair_intra[0];
      end else begin
        line7_intra <= pair_intra[1];
      end

      if (frame_bottom) begin
        corner_luma <= pair_luma[15];
        corner_chroma[0] <= pair_chroma[0][7];
        corner_chroma[1] <= pair_chroma[1][7];
        corner_intra <= pair_field ? pair_intra[1] : pair_intra[0];
      end else begin
        corner_luma   <= corner_lane_luma[lane];
        corner_chroma <= corner_lane_chroma[lane];
        corner_intra  <= corner_lane_intra[lane];
      end
    end
  end

  // Keep the top macroblock's edges until its pair is complete
  always_ff @(posedge clk) begin
    if (finish && !pair_end) begin
      upper_column_luma <= right_luma_column;
      upper_column_chroma <= right_chroma_column;
      upper_row_luma <= last_luma_rows[1];
      upper_row_chroma <= last_chroma_rows[1];
      upper_intra <= mb_intra;
      upper_field <= field_mb;
    end
  end

  // Move the pair into the left registers by the kind of the pair. A bottom macroblock of the
  // other kind (concealed under a field top, or decoded field under a concealed top) is placed as
  // ntv_dbf places it, so the pair fills its 32 lines once.
  always_ff @(posedge clk) begin
    if (finish && pair_end) begin
      for (int y = 0; y < 16; y++) begin
        if (mbaff && upper_field) begin
          pair_luma[{4'(y), 1'b0}] <= upper_column_luma[y];
        end else if (mbaff) begin
          pair_luma[{1'b0, 4'(y)}] <= upper_column_luma[y];
        end
        if (!mbaff) begin
          pair_luma[{1'b0, 4'(y)}] <= right_luma_column[y];
        end else if (upper_field) begin
          pair_luma[{4'(y), 1'b1}] <= right_luma_column[y];
        end else begin
          pair_luma[{1'b1, 4'(y)}] <= right_luma_column[y];
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < 8; y++) begin
          if (mbaff && upper_field) begin
            pair_chroma[c][{3'(y), 1'b0}] <= upper_column_chroma[c][y];
          end else if (mbaff) begin
            pair_chroma[c][{1'b0, 3'(y)}] <= upper_column_chroma[c][y];
          end
          if (!mbaff) begin
            pair_chroma[c][{1'b0, 3'(y)}] <= right_chroma_column[c][y];
          end else if (upper_field) begin
            pair_chroma[c][{3'(y), 1'b1}] <= right_chroma_column[c][y];
          end else begin
            pair_chroma[c][{1'b1, 3'(y)}] <= right_chroma_column[c][y];
          end
        end
      end
      pair_intra <= mbaff ? {mb_intra, upper_intra} : {2{mb_intra}};
      pair_field <= mbaff && upper_field;
      corner_lane_luma <= next_corner_luma;
      corner_lane_chroma <= next_corner_chroma;
      corner_lane_intra <= next_corner_intra;
    end
  end

  // Availability of the neighbouring pairs, or macroblocks outside MBAFF, by slice
  always_comb begin
    logic [MB_ADDR_W:0] addr;
    logic [MB_ADDR_W:0] first;
    logic [MB_ADDR_W:0] width;
    logic first_row;
    if (mbaff) begin
      addr = {2'b00, mb_addr[MB_ADDR_W-1:1]};
      first = {2'b00, first_mb[MB_ADDR_W-1:1]};
      first_row = mb_y[MB_POS_W-1:1] == '0;
    end else begin
      addr = {1'b0, mb_addr};
      first = {1'b0, first_mb};
      first_row = mb_y == '0;
    end
    width  = (MB_ADDR_W + 1)'(width_mbs);
    pair_a = mb_x != '0 && addr - 1'b1 >= first;
    pair_b = !first_row && addr - width >= first;
    pair_c = (MB_COLS_W)'(mb_x) + 1'b1 < width_mbs && !first_row && addr - width + 1'b1 >= first;
    pair_d = mb_x != '0 && !first_row && addr - width - 1'b1 >= first;
  end

  // Constrained intra prediction asks the macroblock that holds the samples
  assign left_ok[0] = pair_a && (!constrained || left_intra[0]);
  assign left_ok[1] = pair_a && (!constrained || left_intra[1]);
  assign left_line7_ok = pair_a && (!constrained || line7_intra);
  assign top_ok = (frame_bottom || pair_b) && (!constrained || top_intra);
  assign right_ok = !frame_bottom && pair_c && (!constrained || right_intra);
  assign corner_ok = (frame_bottom ? pair_a : pair_d) && (!constrained || corner_intra);

endmodule
