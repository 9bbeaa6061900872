// Neighbouring motion of frame and MBAFF pictures
module ntv_mvp_nbr
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
#(
    parameter int unsigned QUERIES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic mbaff,
    input logic [MB_COLS_W-1:0] width_mbs,

    // Macroblock in step 1
    input logic [MB_POS_W-1:0] mb_x,
    input logic [MB_POS_W-1:0] mb_y,
    input logic field_mb,
    input logic [15:0] slice_id,
    input blk_t [15:0] cur,
    input logic [15:0] done,

    // Read the rows above at fetch, keep the macroblock's edges at store
    input  logic fetch,
    output logic fetched,
    input  logic store,

    // Positions in 4x4 columns and luma rows, where x of 4 lies above and to the right
    input logic signed [3:0] query_x[QUERIES],
    input logic signed [5:0] query_y[QUERIES],
    output logic [QUERIES-1:0] query_avail,
    output blk_t [QUERIES-1:0] query_blk
);

  localparam int unsigned ROW_W = $bits(nb_row_t);
  localparam int unsigned LINE_ADDR_W = MB_POS_W + 1;

  typedef enum logic [3:0] {
    SRC_NONE,
    SRC_CUR,
    SRC_UPPER,
    SRC_LEFT_TOP,
    SRC_LEFT_BOTTOM,
    SRC_ABOVE_TOP,
    SRC_ABOVE_BOTTOM,
    SRC_RIGHT_TOP,
    SRC_RIGHT_BOTTOM,
    SRC_CORNER_TOP,
    SRC_CORNER_BOTTOM
  } source_e;

  logic bottom_mb;
  logic frame_mb;
  logic first_row;

  assign bottom_mb = mbaff && mb_y[0];
  assign frame_mb  = !field_mb;
  assign first_row = mbaff ? (mb_y[MB_POS_W-1:1] == '0) : (mb_y == '0);

  // Keep bottom rows by column, one per macroblock of an MBAFF pair. The line has one port,
  // because the rows above are read before the walk and the macroblock's own row is written
  // after it.
  logic line_rd;
  logic [LINE_ADDR_W-1:0] line_rd_addr;
  nb_row_t line_rd_data;
  logic line_wr;
  logic [LINE_ADDR_W-1:0] line_wr_addr;
  nb_row_t line_wr_data;

  ntv_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(2 * MAX_MB_COLS)
  ) u_line (
      .clk(clk),
      .en(line_rd || line_wr),
      .wr(line_wr),
      .addr(line_wr ? line_wr_addr : line_rd_addr),
      .wr_data(line_wr_data),
      .rd_data(line_rd_data)
  );

  // Read the rows above, then those above and to the right
  logic reading;
  logic [2:0] read_index;
  logic [2:0] read_count;
  logic capture;
  logic [1:0] capture_index;

  assign read_count = mbaff ? 3'd4 : 3'd2;
  assign line_rd = reading && (read_index < read_count);
  assign line_rd_addr = mbaff ? {mb_x + MB_POS_W'(read_index[1]), read_index[0]}
                              : {mb_x + MB_POS_W'(read_index[0]), 1'b0};

  // Stop a read that a flush left running, so that it never meets the next macroblock's store
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reading <= 1'b0;
      read_index <= '0;
      capture <= 1'b0;
      fetched <= 1'b0;
    end else begin
      capture <= line_rd;
      capture_index <= mbaff ? read_index[1:0] : {read_index[0], 1'b0};
      fetched <= 1'b0;
      if (fetch && bottom_mb) begin
        reading <= 1'b0;
        fetched <= 1'b1;
      end else if (fetch) begin
        reading <= 1'b1;
        read_index <= '0;
      end else if (reading) begin
        read_index <= read_index + 1'b1;
        if (read_index == read_count) begin
          reading <= 1'b0;
          fetched <= 1'b1;
        end
      end
    end
  end

  // Rows of the pair above and the pair above and to the right
  nb_row_t [1:0] above;
  nb_row_t [1:0] right;

  always_ff @(posedge clk) begin
    if (capture) begin
      case (capture_index)
        2'd0: above[0] <= line_rd_data;
        2'd1: above[1] <= line_rd_data;
        2'd2: right[0] <= line_rd_data;
        default: right[1] <= line_rd_data;
      endcase
    end
  end

  // Edges kept from earlier macroblocks. A pair is located by the field decoding flag of its top
  // macroblock, and each macroblock is scaled by its own flag, because a concealed bottom
  // macroblock is a frame macroblock under a decoded field macroblock.
  blk_t [1:0][3:0] left;
  logic [15:0] left_slice_id;
  logic left_field;
  logic [1:0] left_mb_field;
  blk_t [1:0] corner;
  logic [15:0] corner_slice_id;
  logic corner_field;
  logic [1:0] corner_mb_field;
  blk_t [3:0] upper;
  logic upper_field;
  blk_t [3:0] pair_right;

  assign line_wr = store;
  assign line_wr_addr = {mb_x, bottom_mb};

  always_comb begin
    line_wr_data.slice_id = slice_id;
    line_wr_data.field = field_mb;
    for (int x = 0; x < 4; x++) begin
      line_wr_data.row[x] = cur[12+x];
    end
  end

  always_ff @(posedge clk) begin
    if (store && mbaff && !bottom_mb) begin
      for (int i = 0; i < 4; i++) begin
        upper[i] <= cur[12+i];
        pair_right[i] <= cur[4*i+3];
      end
      upper_field <= field_mb;
    end
    if (store && (!mbaff || bottom_mb)) begin
      for (int i = 0; i < 4; i++) begin
        left[0][i] <= mbaff ? pair_right[i] : cur[4*i+3];
        left[1][i] <= cur[4*i+3];
      end
      left_slice_id <= slice_id;
      left_field <= mbaff ? upper_field : field_mb;
      left_mb_field <= {field_mb, mbaff ? upper_field : field_mb};
      corner[0] <= above[0].row[3];
      corner[1] <= above[1].row[3];
      corner_slice_id <= above[0].slice_id;
      corner_field <= above[0].field;
      corner_mb_field <= {above[1].field, above[0].field};
    end
  end

  // Availability of the neighbouring macroblocks or pairs
  logic left_avail;
  logic above_avail;
  logic right_avail;
  logic corner_avail;

  assign left_avail = (mb_x != '0) && (left_slice_id == slice_id);
  assign above_avail = !first_row && (above[0].slice_id == slice_id);
  assign right_avail = !first_row && (MB_COLS_W'(mb_x) + 1'b1 < width_mbs)
      && (right[0].slice_id == slice_id);
  assign corner_avail = !first_row && (mb_x != '0) && (corner_slice_id == slice_id);

  // Macroblock and 4x4 row of a position (6.4.12, Table 6-4 for MBAFF)
  function automatic logic [5:0] locate(input logic signed [3:0] x, input logic signed [5:0] y);
    source_e source;
    logic [1:0] row;
    logic signed [6:0] frame_row;
    logic [3:0] field_row;
    source = SRC_NONE;
    row = y[3:2];
    frame_row = 7'(y) + 7'(y);
    field_row = '0;
    if (x >= 0 && x < 4 && y >= 0) begin
      source = SRC_CUR;
    end else if (x >= 4 && y >= 0) begin
      source = SRC_NONE;
    end else if (!mbaff) begin
      if (x < 0 && y >= 0) begin
        source = left_avail ? SRC_LEFT_TOP : SRC_NONE;
      end else if (x < 0) begin
        source = corner_avail ? SRC_CORNER_TOP : SRC_NONE;
      end else if (x < 4) begin
        source = above_avail ? SRC_ABOVE_TOP : SRC_NONE;
      end else begin
        source = right_avail ? SRC_RIGHT_TOP : SRC_NONE;
      end
      if (y < 0) begin
        row = 2'd3;
      end
    end else if (frame_mb) begin
      if (x < 0 && y < 0 && !bottom_mb) begin
        source = corner_avail ? SRC_CORNER_BOTTOM : SRC_NONE;
        row = 2'd3;
      end else if (x < 0 && y < 0 && !left_field) begin
        source = left_avail ? SRC_LEFT_TOP : SRC_NONE;
        row = 2'd3;
      end else if (x < 0 && !left_field) begin
        source = !left_avail ? SRC_NONE : (bottom_mb ? SRC_LEFT_BOTTOM : SRC_LEFT_TOP);
      end else if (x < 0) begin
        // Frame rows of a field pair alternate between its macroblocks
        source = !left_avail ? SRC_NONE : (y[0] ? SRC_LEFT_BOTTOM : SRC_LEFT_TOP);
        field_row = 4'((y + (bottom_mb ? 6'sd16 : 6'sd0)) >>> 1);
        row = 2'(field_row >> 2);
      end else if (x < 4) begin
        source = bottom_mb ? SRC_UPPER : (above_avail ? SRC_ABOVE_BOTTOM : SRC_NONE);
        row = 2'd3;
      end else begin
        source = (bottom_mb || !right_avail) ? SRC_NONE : SRC_RIGHT_BOTTOM;
        row = 2'd3;
      end
    end else begin
      if (x < 0 && y < 0) begin
        source = !corner_avail ? SRC_NONE
            : ((!bottom_mb && corner_field) ? SRC_CORNER_TOP : SRC_CORNER_BOTTOM);
        row = 2'd3;
      end else if (x < 0 && left_field) begin
        source = !left_avail ? SRC_NONE : (bottom_mb ? SRC_LEFT_BOTTOM : SRC_LEFT_TOP);
      end else if (x < 0) begin
        // A field row of a frame pair lies in its upper or lower macroblock
        frame_row = frame_row + 7'(bottom_mb);
        source = !left_avail ? SRC_NONE : (frame_row[4] ? SRC_LEFT_BOTTOM : SRC_LEFT_TOP);
        row = frame_row[3:2];
      end else if (x < 4) begin
        source = !above_avail ? SRC_NONE
            : ((!bottom_mb && above[0].field) ? SRC_ABOVE_TOP : SRC_ABOVE_BOTTOM);
        row = 2'd3;
      end else begin
        source = !right_avail ? SRC_NONE
            : ((!bottom_mb && right[0].field) ? SRC_RIGHT_TOP : SRC_RIGHT_BOTTOM);
        row = 2'd3;
      end
    end
    return {source, row};
  endfunction

  // Scale a neighbour between frame and field units (8.4.1.3.1)
  function automatic blk_t scale(input blk_t blk, input logic nb_field);
    blk_t result;
    result = blk;
    for (int l = 0; l < 2; l++) begin
      if (blk.ref_idx[l] >= 0 && field_mb && !nb_field) begin
        result.ref_idx[l] = blk.ref_idx[l] <<< 1;
        result.mv[l].y = $signed(blk.mv[l].y + 16'(blk.mv[l].y < 0)) >>> 1;
      end else if (blk.ref_idx[l] >= 0 && !field_mb && nb_field) begin
        result.ref_idx[l] = blk.ref_idx[l] >>> 1;
        result.mv[l].y = blk.mv[l].y <<< 1;
      end
    end
    return result;
  endfunction

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    source_e source;
    logic [1:0] row;
    logic [1:0] column;
    blk_t blk;
    logic avail;
    logic nb_field;

    assign {source, row} = locate(query_x[q], query_y[q]);
    assign column = query_x[q][1:0];

    always_comb begin
      blk = '0;
      avail = 1'b1;
      nb_field = field_mb;
      case (source)
        SRC_CUR: begin
          blk   = cur[{row, column}];
          avail = done[{row, column}];
        end
        SRC_UPPER: begin
          blk = upper[column];
          nb_field = upper_field;
        end
        SRC_LEFT_TOP: begin
          blk = left[0][row];
          nb_field = left_mb_field[0];
        end
        SRC_LEFT_BOTTOM: begin
          blk = left[1][row];
          nb_field = left_mb_field[1];
        end
        SRC_ABOVE_TOP: begin
          blk = above[0].row[column];
          nb_field = above[0].field;
        end
        SRC_ABOVE_BOTTOM: begin
          blk = above[1].row[column];
          nb_field = above[1].field;
        end
        SRC_RIGHT_TOP: begin
          blk = right[0].row[0];
          nb_field = right[0].field;
        end
        SRC_RIGHT_BOTTOM: begin
          blk = right[1].row[0];
          nb_field = right[1].field;
        end
        SRC_CORNER_TOP: begin
          blk = corner[0];
          nb_field = corner_mb_field[0];
        end
        SRC_CORNER_BOTTOM: begin
          blk = corner[1];
          nb_field = corner_mb_field[1];
        end
        default: avail = 1'b0;
      endcase
    end

    assign query_avail[q] = avail;
    assign query_blk[q]   = mbaff ? scale(blk, nb_field) : blk;
  end

  // The slice of a pair is that of its top macroblock
  logic unused;
  assign unused = ^{above[1].slice_id, right[1].slice_id};

endmodule
