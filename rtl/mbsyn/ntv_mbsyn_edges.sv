// Neighbor edges and the MBAFF neighbor mapping
module ntv_mbsyn_edges
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice and macroblock position
    input logic slice_start,
    input mb_addr_t first_mb,
    input logic [MB_COLS_W-1:0] width_mbs,
    input logic mbaff,
    input logic mb_field,
    input mb_addr_t mb_addr,
    input logic [MB_POS_W-1:0] mb_x,
    input logic [MB_POS_W-1:0] mb_y,

    // Line buffer read at macroblock start, edges written at commit
    input logic nbr_rd,
    input logic latch_top,
    input logic nbr_we,
    input logic pair_begin,
    input nbr_t own_bottom,
    input nbr_t own_right,

    // Edges as the current macroblock sees them
    output nbr_t top,
    output nbr_t left,
    output logic top_avail,
    output logic left_avail,
    output logic [3:0] left_inter,
    output logic corner_avail,
    output logic corner_is_inter,

    // Field flag of a pair without mb_field_decoding_flag, and its context increment
    output logic field_inferred,
    output logic [1:0] field_inc
);

  // Bottom edges of the pair above (only top_b outside MBAFF) and of this pair's top macroblock
  nbr_t top_t;
  nbr_t top_b;
  nbr_t pair_top;
  nbr_t pair_top_right;

  // Right edges of the left pair (only left_b outside MBAFF)
  nbr_t left_t;
  nbr_t left_b;
  logic left_field;

  // Field flag and intra flags of the pair row above, per column
  logic [MAX_MB_COLS-1:0] field_row;
  logic [MAX_MB_COLS-1:0] inter_row_t;
  logic [MAX_MB_COLS-1:0] inter_row_b;
  logic above_field;
  logic [1:0] above_inter;
  logic corner_field;
  logic [1:0] corner_inter;

  logic bottom;
  assign bottom = mbaff && mb_addr[0];

  // Top-neighbor line buffers, one per macroblock of a pair. They are single-port, because the
  // read at macroblock start and the edge writes at commit come from different layer states.
  nbr_t nbr_rd_data;
  nbr_t nbr_rd_data_t;
  logic nbr_we_b;
  logic nbr_we_t;

  assign nbr_we_b = nbr_we && (!mbaff || bottom);
  assign nbr_we_t = nbr_we && mbaff && !bottom;

  ntv_ram_sp #(
      .WIDTH(NBR_W),
      .DEPTH(MAX_MB_COLS)
  ) u_nbr_ram (
      .clk(clk),
      .en(nbr_rd || nbr_we_b),
      .wr(nbr_we_b),
      .addr(mb_x),
      .wr_data(own_bottom),
      .rd_data(nbr_rd_data)
  );

  ntv_ram_sp #(
      .WIDTH(NBR_W),
      .DEPTH(MAX_MB_COLS)
  ) u_nbr_ram_top (
      .clk(clk),
      .en((nbr_rd && mbaff) || nbr_we_t),
      .wr(nbr_we_t),
      .addr(mb_x),
      .wr_data(own_bottom),
      .rd_data(nbr_rd_data_t)
  );

  // Availability of the left, upper and upper-left macroblock or pair
  mb_addr_t unit_addr;
  mb_addr_t first_unit;
  logic [MB_POS_W-1:0] unit_row;
  logic unit_left_avail;
  logic unit_top_avail;
  logic unit_corner_avail;

  assign unit_addr = mbaff ? (mb_addr >> 1) : mb_addr;
  assign first_unit = mbaff ? (first_mb >> 1) : first_mb;
  assign unit_row = mbaff ? (mb_y >> 1) : mb_y;
  assign unit_left_avail = (mb_x != '0) && (unit_addr > first_unit);
  assign unit_top_avail = (unit_row != '0) &&
      ({1'b0, unit_addr} >= ({1'b0, first_unit} + (MB_ADDR_W + 1)'(width_mbs)));
  assign unit_corner_avail = (mb_x != '0) && (unit_row != '0) &&
      ({1'b0, unit_addr} >= ({1'b0, first_unit} + (MB_ADDR_W + 1)'(width_mbs) + (MB_ADDR_W + 1)'(1)));

  // Infer a missing field flag from the left pair, else the pair above, else frame
  always_comb begin
    if (unit_left_avail) begin
      field_inferred = left_field;
    end else if (unit_top_avail) begin
      field_inferred = field_row[mb_x];
    end else begin
      field_inferred = 1'b0;
    end
  end

  // Scale a vertical absMvdComp between frame and field macroblocks
  function automatic logic [MVD_SUM_W-1:0] scale_mvd(input logic [MVD_SUM_W-1:0] value,
                                                     input logic twice, input logic half);
    if (twice) begin
      return (value >= MVD_SUM_W'(MVD_SATURATE / 2)) ? MVD_SUM_W'(MVD_SATURATE) : (value << 1);
    end else if (half) begin
      return value >> 1;
    end
    return value;
  endfunction

  // Upper neighbor: Table 6-4 for yN below 0
  logic top_is_field;
  logic top_twice;
  logic top_half;

  always_comb begin
    top_avail = unit_top_avail;
    top_is_field = 1'b0;
    if (!mbaff) begin
      top = top_b;
    end else if (!mb_field && bottom) begin
      top = pair_top;
      top_avail = 1'b1;
    end else if (mb_field && !bottom && above_field) begin
      top = top_t;
      top_is_field = 1'b1;
    end else begin
      top = top_b;
      top_is_field = above_field;
    end
    top_twice = mbaff && !mb_field && top_is_field;
    top_half  = mbaff && mb_field && !top_is_field;
    for (int list = 0; list < 2; list++) begin
      for (int index = 0; index < 4; index++) begin
        top.cabac.mvd_edge[list][index][1] =
            scale_mvd(top.cabac.mvd_edge[list][index][1], top_twice, top_half);
      end
      if (top_twice) begin
        top.cabac.ref_gt0[list] = top.cabac.ref_gt1[list];
      end
    end
  end

  // Left neighbor: Table 6-4 for xN below 0, one macroblock and row per 4x4 row
  logic [3:0] row_bottom;
  logic [3:0][1:0] row_source;
  logic [1:0] chroma_bottom;
  logic [1:0] chroma_source;
  logic left_twice;
  logic left_half;
  nbr_t row_nbr;

  always_comb begin
    for (int row = 0; row < 4; row++) begin
      case ({
        mb_field, left_field
      })
        2'b01: begin
          row_bottom[row] = 1'b0;
          row_source[row] = bottom ? (2'd2 + 2'(row >> 1)) : 2'(row >> 1);
        end
        2'b10: begin
          row_bottom[row] = (row >= 2);
          row_source[row] = {row[0], 1'b0};
        end
        default: begin
          row_bottom[row] = bottom;
          row_source[row] = 2'(row);
        end
      endcase
    end
    for (int row = 0; row < 2; row++) begin
      case ({
        mb_field, left_field
      })
        2'b01: begin
          chroma_bottom[row] = 1'b0;
          chroma_source[row] = bottom;
        end
        2'b10: begin
          chroma_bottom[row] = row[0];
          chroma_source[row] = 1'b0;
        end
        default: begin
          chroma_bottom[row] = bottom;
          chroma_source[row] = row[0];
        end
      endcase
    end
    if (!mbaff) begin
      row_bottom = '1;
      row_source = {2'd3, 2'd2, 2'd1, 2'd0};
      chroma_bottom = '1;
      chroma_source = 2'b10;
    end
    left_twice = mbaff && !mb_field && left_field;
    left_half = mbaff && mb_field && !left_field;

    // Macroblock-level facts come from the neighbor of row 0
    left = row_bottom[0] ? left_b : left_t;
    for (int row = 0; row < 4; row++) begin
      row_nbr = row_bottom[row] ? left_b : left_t;
      left_inter[row] = row_nbr.inter;
      left.modes[row] = row_nbr.modes[row_source[row]];
      left.total_luma[row] = row_nbr.total_luma[row_source[row]];
      for (int list = 0; list < 2; list++) begin
        left.cabac.mvd_edge[list][row][0] = row_nbr.cabac.mvd_edge[list][row_source[row]][0];
        left.cabac.mvd_edge[list][row][1] =
            scale_mvd(row_nbr.cabac.mvd_edge[list][row_source[row]][1], left_twice, left_half);
      end
    end
    for (int row8 = 0; row8 < 2; row8++) begin
      row_nbr = row_bottom[row8*2] ? left_b : left_t;
      left.cabac.cbp[row8*2+1] = row_nbr.cabac.cbp[{1'b0, row_source[row8*2][1], 1'b1}];
      for (int list = 0; list < 2; list++) begin
        left.cabac.ref_gt0[list][row8*2+1] = left_twice ?
            row_nbr.cabac.ref_gt1[list][{row_source[row8*2][1], 1'b1}] :
            row_nbr.cabac.ref_gt0[list][{row_source[row8*2][1], 1'b1}];
      end
    end
    for (int row = 0; row < 2; row++) begin
      row_nbr = chroma_bottom[row] ? left_b : left_t;
      left.total_cb[row] = row_nbr.total_cb[chroma_source[row]];
      left.total_cr[row] = row_nbr.total_cr[chroma_source[row]];
    end
    left_avail = unit_left_avail;
  end

  // Upper-left macroblock, for intra modes that read its corner sample
  always_comb begin
    if (!mbaff) begin
      corner_avail = unit_corner_avail;
      corner_is_inter = corner_inter[0];
    end else if (!mb_field && bottom) begin
      corner_avail = unit_left_avail;
      corner_is_inter = left_field ? left_b.inter : left_t.inter;
    end else if (mb_field && !bottom && corner_field) begin
      corner_avail = unit_corner_avail;
      corner_is_inter = corner_inter[1];
    end else begin
      corner_avail = unit_corner_avail;
      corner_is_inter = corner_inter[0];
    end
  end

  assign field_inc = 2'(unit_left_avail && left_field) + 2'(unit_top_avail && above_field);

  // Keep the upper edges for the pair and the left edges for the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_t <= '0;
      top_b <= '0;
      pair_top <= '0;
      pair_top_right <= '0;
      left_t <= '0;
      left_b <= '0;
      left_field <= 1'b0;
      field_row <= '0;
      inter_row_t <= '0;
      inter_row_b <= '0;
      above_field <= 1'b0;
      above_inter <= '0;
      corner_field <= 1'b0;
      corner_inter <= '0;
    end else begin
      // A bottom macroblock reads the upper pair again, because a skip run may have covered its
      // top macroblock, and takes only its bottom edge, which the top macroblock left in place
      if (latch_top) begin
        top_b <= nbr_rd_data;
        if (!bottom) begin
          top_t <= nbr_rd_data_t;
        end
      end

      // Take the column's row flags before this pair overwrites them
      if (pair_begin) begin
        above_field  <= field_row[mb_x];
        above_inter  <= {inter_row_t[mb_x], inter_row_b[mb_x]};
        corner_field <= above_field;
        corner_inter <= above_inter;
      end

      if (slice_start) begin
        left_t <= '0;
        left_b <= '0;
        left_field <= 1'b0;
      end else if (nbr_we) begin
        if (mbaff && !bottom) begin
          pair_top <= own_bottom;
          pair_top_right <= own_right;
          inter_row_t[mb_x] <= own_bottom.inter;
        end else begin
          left_t <= mbaff ? pair_top_right : '0;
          left_b <= own_right;
          left_field <= mbaff && mb_field;
          field_row[mb_x] <= mbaff && mb_field;
          inter_row_b[mb_x] <= own_bottom.inter;
        end
      end
    end
  end

endmodule

