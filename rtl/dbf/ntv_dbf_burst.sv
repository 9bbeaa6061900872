// Address and data of one write-back burst
module ntv_dbf_burst
  import ntv_pkg::*;
  import ntv_dbf_pkg::*;
(
    input burst_e burst,
    input logic frame_order,
    input logic field,
    input logic bottom,
    input logic [MB_POS_W-1:0] mb_x,
    input logic [MB_POS_W-1:0] mb_y,
    input mb_addr_t mb_addr,
    input emap_e emap,
    input addr_t slot_base,
    input addr_t emap_base,
    input logic [MB_POS_W-1:0] page_cols,
    input logic [511:0] emap_bytes,
    input logic [63:0] emap_strb,
    input logic [19:0][19:0][7:0] win,
    input logic [1:0][11:0][11:0][7:0] winc,
    input logic [3:0][15:0][7:0] top_luma,
    input logic [3:0][15:0][7:0] top_chroma,
    input logic [15:0][15:0][7:0] prev_luma,
    input logic [1:0][7:0][7:0][7:0] prev_chroma,
    output addr_t next_addr,
    output logic [511:0] next_data,
    output logic [63:0] next_strb
);

  typedef enum logic [1:0] {
    FROM_TOP,
    FROM_PREV,
    FROM_CUR
  } source_e;

  source_e source;
  logic chroma;
  logic pending;
  logic [1:0] index;

  // Decode the burst
  always_comb begin
    source  = FROM_CUR;
    chroma  = 1'b0;
    pending = 1'b0;
    index   = '0;
    case (burst)
      B_TOP_P0, B_TOP_P1, B_TOP_PC: source = FROM_TOP;
      B_PREV_L0, B_PREV_L1, B_PREV_L2, B_PREV_C0, B_PREV_P0, B_PREV_P1, B_PREV_PC:
      source = FROM_PREV;
      default: source = FROM_CUR;
    endcase
    case (burst)
      B_TOP_P1, B_PREV_L1, B_PREV_P1, B_CUR_L1, B_CUR_P1: index = 2'd1;
      B_PREV_L2, B_CUR_L2: index = 2'd2;
      default: index = 2'd0;
    endcase
    chroma = burst inside {B_TOP_PC, B_PREV_C0, B_PREV_PC, B_CUR_C0, B_CUR_PC};
    pending = burst inside {B_TOP_P0, B_TOP_P1, B_TOP_PC, B_PREV_P0, B_PREV_P1, B_PREV_PC,
                            B_CUR_P0, B_CUR_P1, B_CUR_PC};
  end

  // Gather four lines and place the block
  always_comb begin
    logic [MB_POS_W-1:0] bx;
    logic [MB_POS_W-1:0] by;
    logic [2:0] block_row;
    logic [MB_POS_W-1:0] page_row;
    logic [3:0][15:0][7:0] lines;
    addr_t page;
    bx = source == FROM_PREV ? mb_x - 1'b1 : mb_x;
    by = source == FROM_TOP ? mb_y - 1'b1 : mb_y;
    lines = '0;
    for (int l = 0; l < 4; l++) begin
      logic [3:0] r;

      // Macroblock row of line l
      if (chroma) begin
        r = frame_order ? {1'b0, pending, 2'(l)} : {1'b0, 2'(l), pending};
      end else if (frame_order) begin
        r = pending ? {2'd3, 2'(l)} : {index, 2'(l)};
      end else begin
        r = {pending, 2'(l), index[0]};
      end

      // Samples of that row; chroma pairs interleave Cb and Cr
      for (int k = 0; k < 16; k++) begin
        if (!chroma) begin
          case (source)
            FROM_CUR:  lines[l][k] = win[4+r][4+k];
            FROM_PREV: lines[l][k] = prev_luma[r][k];
            default:   lines[l][k] = r >= 4'd12 ? win[r-4'd12][4+k] : top_luma[r[1:0]][k];
          endcase
        end else begin
          case (source)
            FROM_CUR:  lines[l][k] = winc[k%2][4+r[2:0]][4+k/2];
            FROM_PREV: lines[l][k] = prev_chroma[k%2][r[2:0]][k/2];
            default: begin
              lines[l][k] = r[2] ? winc[k%2][r[1:0]][4+k/2] : top_chroma[r[1:0]][(k%2)*8+k/2];
            end
          endcase
        end
      end
    end

    // Block row within the page; a field macroblock row fills one parity of a page row
    if (chroma) begin
      if (field) begin
        block_row = {1'b0, bottom, pending};
      end else begin
        block_row = frame_order ? {1'b0, by[0], pending} : {1'b0, pending, by[0]};
      end
    end else if (field) begin
      block_row = {bottom, pending ? 2'd3 : index};
    end else if (frame_order) begin
      block_row = {by[0], pending ? 2'd3 : index};
    end else begin
      block_row = {index[0], by[0], pending};
    end

    page_row = field ? by : by >> 1;
    page = slot_base + ((addr_t'(page_row) * addr_t'(page_cols) + addr_t'(bx[MB_POS_W-1:1])) << 11);
    next_strb = '1;
    next_data = lines;
    if (burst == B_EMAP) begin
      next_addr = emap_base + addr_t'({mb_addr[MB_ADDR_W-1:6], 6'd0});
      next_data = emap_bytes;
      next_strb = emap_strb;
      next_data[mb_addr[5:0]*8+:8] = emap;
      next_strb[mb_addr[5:0]] = 1'b1;
    end else if (chroma) begin
      next_addr = page + addr_t'(PAGE_CHROMA_OFFSET) + addr_t'({block_row[1:0], bx[0], 6'd0});
    end else begin
      next_addr = page + addr_t'({block_row, bx[0], 6'd0});
    end
  end

endmodule
