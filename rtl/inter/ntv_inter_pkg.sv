// Inter prediction types
package ntv_inter_pkg;
  import ntv_pkg::*;

  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned PARAM_SLOTS = 4;
  localparam int unsigned PARAM_INDEX_W = 2;
  localparam int unsigned DPOC_W = 16;
  localparam int unsigned TX_W = 16;
  localparam int unsigned LANES = 32;

  typedef logic signed [WEIGHT_W-1:0] weight_t;

  // Weighting of one plane, for the own list, the list 0 copy and after the shift
  typedef struct packed {
    weight_t own;
    weight_t other;
    weight_t offset;
  } plane_weight_t;

  // Weighting of one window, plane 0 luma or Cb and plane 1 Cr
  typedef struct packed {
    logic [SHIFT_W-1:0]  shift;
    plane_weight_t [1:0] plane;
  } window_weight_t;

  // Weight table entry, the weight_entry_t fields without the reserved bits
  typedef struct packed {
    logic chroma_flag;
    logic luma_flag;
    logic signed [7:0] cr_offset;
    weight_t cr_weight;
    logic signed [7:0] cb_offset;
    weight_t cb_weight;
    logic signed [7:0] luma_offset;
    weight_t luma_weight;
  } table_entry_t;

  localparam int unsigned ENTRY_W = $bits(table_entry_t);
  localparam int unsigned ENTRIES_PER_WORD = 4;

  // Implicit slices keep the picture order distances in the same place, each the current POC
  // minus the reference POC, saturated. Field macroblocks of MBAFF frames use the field ones.
  typedef struct packed {
    logic [ENTRY_W-3*DPOC_W-2:0] unused;
    logic long_term;
    logic signed [DPOC_W-1:0] bottom_distance;
    logic signed [DPOC_W-1:0] top_distance;
    logic signed [DPOC_W-1:0] distance;
  } order_entry_t;

  typedef enum logic [1:0] {
    WP_DEFAULT  = 2'd0,
    WP_EXPLICIT = 2'd1,
    WP_IMPLICIT = 2'd2
  } wp_mode_e;

  // tx of H.264 8.4.1.2.3 for |td| of index + 1, computed during elaboration only
  typedef logic [TX_W-1:0] tx_table_t[128];

  function automatic tx_table_t make_tx_table();
    tx_table_t table_out;
    for (int td = 1; td <= 128; td++) begin
      table_out[td-1] = TX_W'((16384 + td / 2) / td);
    end
    return table_out;
  endfunction

endpackage
