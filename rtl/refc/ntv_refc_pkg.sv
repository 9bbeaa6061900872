// Reference cache types
package ntv_refc_pkg;
  import ntv_pkg::*;

  localparam int unsigned COORD_W = 14;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned SETS = 16;
  localparam int unsigned SET_W = 4;
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned LINES = SETS * WAYS;
  localparam int unsigned LINE_W = SET_W + WAY_W;
  localparam int unsigned ROW_SLOTS = 8;
  localparam int unsigned COL_SLOTS = 3;
  localparam int unsigned KEY_W = 7;
  localparam int unsigned TAG_W = SLOT_W + 1 + 1 + 1 + 5 + KEY_W;
  localparam int unsigned NUMBER_W = 8;
  localparam int unsigned WIN_BYTES = 24;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic signed [COORD_W:0] scoord_t;
  typedef logic [TAG_W-1:0] line_tag_t;
  typedef logic [NUMBER_W-1:0] window_number_t;

  // How the reference is read, as frame lines in frame order, frame lines from parity-split
  // blocks, or the lines of one field of parity-split blocks
  typedef enum logic [1:0] {
    ORDER_FRAME = 2'd0,
    ORDER_SPLIT = 2'd1,
    ORDER_FIELD = 2'd2
  } order_e;

  // One window as the walk hands it to the tag stage
  typedef struct packed {
    logic chroma;
    logic list;
    logic [3:0] block;
    logic [1:0] width4;
    logic [1:0] height4;
    logic [1:0] pred_flags;
    logic [1:0][REF_IDX_W-1:0] ref_idx;
    mv_t mv;
    logic last_of_mb;
    order_e order;
    logic parity;  // field read: parity of the reference field
    slot_t slot;
    addr_t base;
    scoord_t origin_x;
    scoord_t origin_y;
    coord_t col_first;  // block columns after clamping
    coord_t col_last;
    coord_t row_first;  // frame and field read: block rows
    coord_t row_last;
    logic [1:0] parity_used;  // parity-split read: parities present
    logic [1:0][COORD_W-1:0] field_first;  // parity-split read: field block rows per parity
    logic [1:0][COORD_W-1:0] field_last;
  } win_req_t;

  // Window as the serve stage needs it
  typedef struct packed {
    logic chroma;
    logic list;
    logic [3:0] block;
    logic [1:0] width4;
    logic [1:0] height4;
    logic [1:0] pred_flags;
    logic [1:0][REF_IDX_W-1:0] ref_idx;
    mv_t mv;
    logic last_of_mb;
    order_e order;
    slot_t slot;
    scoord_t origin_x;
    scoord_t origin_y;
    logic [7:0] col_first;
    logic [1:0] columns;  // block columns minus 1
    logic [9:0] row_first;
    logic [1:0][8:0] field_first;
  } serve_req_t;

  // Way of each block of the window, by row slot and column slot
  typedef logic [ROW_SLOTS-1:0][COL_SLOTS-1:0][WAY_W-1:0] way_map_t;

  typedef struct packed {
    serve_req_t req;
    way_map_t   ways;
  } desc_t;

  // Bank phase of a block row, frame and field rows modulo four and parity-split rows by parity
  // and row
  /* verilator lint_off UNUSEDSIGNAL */  // only the low bits of the row select the phase
  function automatic logic [1:0] row_phase(input order_e order, input coord_t row,
                                           input logic parity);
    return (order == ORDER_SPLIT) ? {parity, row[0]} : row[1:0];
  endfunction

  // Row bits of the set index, the two above the phase
  function automatic logic [1:0] row_high(input order_e order, input coord_t row);
    return (order == ORDER_SPLIT) ? row[2:1] : row[3:2];
  endfunction

  // Row bits of the tag, above the set
  function automatic logic [KEY_W-1:0] row_key(input order_e order, input coord_t row);
    return (order == ORDER_SPLIT) ? KEY_W'(row >> 3) : KEY_W'(row >> 4);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Set of a block. The slot and plane are folded in so that the same place in several
  // references, or in both planes, spreads over the sets.
  function automatic logic [SET_W-1:0] set_of(input logic [1:0] col_bits, input logic [1:0] high,
                                              input slot_t slot, input logic chroma);
    return {col_bits, high} ^ {slot[2:0], chroma} ^ {slot[4:3], 2'b00};
  endfunction

endpackage
