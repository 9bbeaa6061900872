// Motion vector prediction types
package ntv_mvp_pkg;
  import ntv_pkg::*;

  // Reference index with -1 for a list that is not used
  typedef logic signed [REF_IDX_W:0] sref_t;

  localparam sref_t NO_REF = -1;

  // Motion of one neighbouring 4x4 block in one list
  typedef struct packed {
    logic  avail;
    sref_t ref_idx;
    mv_t   mv;
  } nb_t;

  // Motion of one 4x4 block in both lists
  typedef struct packed {
    sref_t [1:0] ref_idx;
    mv_t [1:0]   mv;
  } blk_t;

  // Predictor shapes of 8.4.1.3
  typedef enum logic [2:0] {
    SHAPE_MEDIAN = 3'd0,
    SHAPE_16X8_TOP = 3'd1,
    SHAPE_16X8_BOTTOM = 3'd2,
    SHAPE_8X16_LEFT = 3'd3,
    SHAPE_8X16_RIGHT = 3'd4,
    SHAPE_SKIP = 3'd5
  } shape_e;

  // Top line buffer entry: bottom row of a macroblock and its slice
  typedef struct packed {
    logic [15:0] slice_id;
    blk_t [3:0]  row;
  } line_t;

  // List entry tables: 8 slice slots, 2 lists, 16 entry pairs
  localparam int unsigned REF_TAB_DEPTH = SLICE_SLOTS * 2 * (MAX_REFS / 2);
  localparam int unsigned REF_TAB_ADDR_W = $clog2(REF_TAB_DEPTH);

  // Reference facts kept per list entry for the motion store
  typedef struct packed {
    logic valid;
    logic long_term;
    parity_e parity;
    serial_t serial;
  } ref_fact_t;

  // Raster index of a luma4x4BlkIdx (6.4.3)
  function automatic logic [3:0] raster_of_block(input logic [3:0] block);
    return {block[3], block[1], block[2], block[0]};
  endfunction

endpackage
