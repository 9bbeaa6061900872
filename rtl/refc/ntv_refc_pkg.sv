// Reference cache types
package ntv_refc_pkg;
  import ntv_pkg::*;

  localparam int unsigned COORD_W = 14;
  localparam int unsigned BANKS = 16;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned ROW_SLOTS = 8;
  localparam int unsigned COL_SLOTS = 3;
  localparam int unsigned KEY_W = 11;
  localparam int unsigned WIN_BYTES = 24;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic signed [COORD_W:0] scoord_t;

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
    logic frame_order;
    slot_t slot;
    addr_t base;
    scoord_t origin_x;
    scoord_t origin_y;
    coord_t max_x;
    coord_t max_y;
    logic [4:0] lines;
    coord_t col_first;  // block columns after clamping
    coord_t col_last;
    coord_t row_first;  // frame order: block rows; field order: unused
    coord_t row_last;
    logic [1:0] parity_used;  // field order: parities present
    logic [1:0][COORD_W-1:0] field_first;  // field order: first and last field block row per parity
    logic [1:0][COORD_W-1:0] field_last;
  } win_req_t;

  // Cache line of one block of the window
  typedef struct packed {
    logic used;
    logic [BANK_W-1:0] bank;
    logic [WAY_W-1:0] way;
  } entry_t;

  typedef entry_t [ROW_SLOTS-1:0][COL_SLOTS-1:0] entry_map_t;

  // Window with its lines, waiting to be served
  typedef struct packed {
    win_req_t   req;
    entry_map_t entries;
  } desc_t;

  // Row phase of a block row: frame rows modulo four, field rows by parity and row
  /* verilator lint_off UNUSEDSIGNAL */  // only the low bits of the row select the phase
  function automatic logic [1:0] row_phase(input logic frame_order, input coord_t row,
                                           input logic parity);
    return frame_order ? row[1:0] : {parity, row[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
