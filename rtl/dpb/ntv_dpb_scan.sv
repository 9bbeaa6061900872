// DPB table scan
module ntv_dpb_scan
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input logic clk,
    input dpb_entry_t [MAX_SLOTS-1:0] table_q,
    input logic [MAX_SLOTS-1:0] recon,
    input logic [MAX_SLOTS-1:0] out_wait,
    input logic [MAX_SLOTS-1:0] desc_wait,
    input logic [MAX_SLOTS-1:0] released,
    input logic pic_open,
    input logic [SLOT_W-1:0] pic_entry,
    input logic [15:0] cur_frame_num,
    input logic [16:0] max_frame_num,
    input logic [MAX_SLOTS-1:0][SLOT_W-1:0] out_order,  // slots, output longest ago first
    input logic [5:0] slot_count,
    output logic [5:0] used_count,
    output logic [5:0] short_count,
    output logic [5:0] long_count,
    output logic bump_found,
    output logic [SLOT_W-1:0] bump_entry,
    output poc_t bump_poc,
    output logic oldest_found,
    output logic [SLOT_W-1:0] oldest_entry,
    output logic oldest_long_found,
    output logic [SLOT_W-1:0] oldest_long_entry,
    output logic recent_found,
    output logic [SLOT_W-1:0] recent_entry,
    output logic free_found,
    output logic [SLOT_W-1:0] free_entry,
    output logic free_entry_found,
    output logic [SLOT_W-1:0] free_slot,
    output logic any_pending
);

  localparam int unsigned NODES = 2 * MAX_SLOTS - 1;
  localparam int unsigned FIRST_LEAF = MAX_SLOTS - 1;
  localparam int unsigned COUNT_W = 6;

  // Search node: whether a candidate was found, its entry and its key
  typedef struct packed {
    logic found;
    logic [SLOT_W-1:0] entry;
    poc_t poc;
    serial_t serial;
  } bump_node_t;

  typedef struct packed {
    logic found;
    logic [SLOT_W-1:0] entry;
    logic signed [17:0] wrap;
  } wrap_node_t;

  typedef struct packed {
    logic found;
    logic [SLOT_W-1:0] entry;
    serial_t serial;
  } serial_node_t;

  typedef struct packed {
    logic found;
    logic [SLOT_W-1:0] index;
  } first_node_t;

  // Every search keeps the lower entry unless the higher one is strictly better, so each tree
  // returns the same entry as a scan from entry 0 upwards
  function automatic bump_node_t bump_pick(input bump_node_t low, input bump_node_t high);
    serial_t gap;
    gap = high.serial - low.serial;
    if (high.found && (!low.found || (high.poc < low.poc) ||
        ((high.poc == low.poc) && gap[SERIAL_W-1]))) begin
      return high;
    end
    return low;
  endfunction

  function automatic wrap_node_t wrap_pick(input wrap_node_t low, input wrap_node_t high);
    if (high.found && (!low.found || (high.wrap < low.wrap))) begin
      return high;
    end
    return low;
  endfunction

  function automatic serial_node_t older_pick(input serial_node_t low, input serial_node_t high);
    if (high.found && (!low.found || (high.serial < low.serial))) begin
      return high;
    end
    return low;
  endfunction

  function automatic serial_node_t newer_pick(input serial_node_t low, input serial_node_t high);
    if (high.found && (!low.found || (high.serial > low.serial))) begin
      return high;
    end
    return low;
  endfunction

  function automatic first_node_t first_pick(input first_node_t low, input first_node_t high);
    return low.found ? low : high;
  endfunction

  // Leaves of the searches, one per entry
  logic [MAX_SLOTS-1:0] counted;
  logic [MAX_SLOTS-1:0] short_used;
  logic [MAX_SLOTS-1:0] long_used;
  logic [MAX_SLOTS-1:0] slot_held;
  bump_node_t [NODES-1:0] bump_tree;
  wrap_node_t [NODES-1:0] oldest_tree;
  serial_node_t [NODES-1:0] long_tree;
  serial_node_t [NODES-1:0] recent_tree;
  first_node_t [NODES-1:0] entry_tree;
  first_node_t [NODES-1:0] slot_tree;
  logic [NODES-1:0][COUNT_W-1:0] used_sum;
  logic [NODES-1:0][COUNT_W-1:0] short_sum;
  logic [NODES-1:0][COUNT_W-1:0] long_sum;

  always_comb begin
    // Mark the entries, leaving out the open picture, which is stored only after bumping
    slot_held = '0;
    for (int e = 0; e < MAX_SLOTS; e++) begin
      counted[e] = table_q[e].used && !(pic_open && (SLOT_W'(e) == pic_entry));
      short_used[e] = counted[e] && (table_q[e].short_fields != '0);
      long_used[e] = counted[e] && (table_q[e].long_fields != '0);
      if (table_q[e].used) begin
        slot_held[table_q[e].slot] = 1'b1;
      end
    end

    // Fill the leaves
    for (int e = 0; e < MAX_SLOTS; e++) begin
      logic [SLOT_W-1:0] candidate;
      candidate = out_order[e];
      bump_tree[FIRST_LEAF+e] = '{
          found: counted[e] && table_q[e].out_needed,
          entry: SLOT_W'(e),
          poc: frame_poc(table_q[e].poc_top, table_q[e].poc_bottom),
          serial: table_q[e].serial
      };
      oldest_tree[FIRST_LEAF+e] = '{
          found: short_used[e],
          entry: SLOT_W'(e),
          wrap: wrap_of(table_q[e].frame_num, cur_frame_num, max_frame_num)
      };
      long_tree[FIRST_LEAF+e] = '{
          found: long_used[e],
          entry: SLOT_W'(e),
          serial: table_q[e].serial
      };
      recent_tree[FIRST_LEAF+e] = '{
          found: (short_used[e] || long_used[e]) && !table_q[e].non_existing,
          entry: SLOT_W'(e),
          serial: table_q[e].serial
      };
      entry_tree[FIRST_LEAF+e] = '{found: !table_q[e].used, index: SLOT_W'(e)};
      slot_tree[FIRST_LEAF+e] = '{
          found:
          (
          6'(candidate) < slot_count
          ) && !
          slot_held[candidate]
          &&
          recon[candidate]
          && !
          out_wait[candidate]
          && !
          desc_wait[candidate]
          && !
          released[candidate],
          index: candidate
      };
      used_sum[FIRST_LEAF+e] = COUNT_W'(counted[e]);
      short_sum[FIRST_LEAF+e] = COUNT_W'(short_used[e]);
      long_sum[FIRST_LEAF+e] = COUNT_W'(long_used[e]);
    end

    // Reduce pairs towards the root; a node's left child holds the lower entries
    for (int n = FIRST_LEAF - 1; n >= 0; n--) begin
      bump_tree[n] = bump_pick(bump_tree[2*n+1], bump_tree[2*n+2]);
      oldest_tree[n] = wrap_pick(oldest_tree[2*n+1], oldest_tree[2*n+2]);
      long_tree[n] = older_pick(long_tree[2*n+1], long_tree[2*n+2]);
      recent_tree[n] = newer_pick(recent_tree[2*n+1], recent_tree[2*n+2]);
      entry_tree[n] = first_pick(entry_tree[2*n+1], entry_tree[2*n+2]);
      slot_tree[n] = first_pick(slot_tree[2*n+1], slot_tree[2*n+2]);
      used_sum[n] = used_sum[2*n+1] + used_sum[2*n+2];
      short_sum[n] = short_sum[2*n+1] + short_sum[2*n+2];
      long_sum[n] = long_sum[2*n+1] + long_sum[2*n+2];
    end
  end

  // Register the roots, which describe the inputs of the cycle before
  always_ff @(posedge clk) begin
    used_count <= used_sum[0];
    short_count <= short_sum[0];
    long_count <= long_sum[0];
    bump_found <= bump_tree[0].found;
    bump_entry <= bump_tree[0].found ? bump_tree[0].entry : '0;
    bump_poc <= bump_tree[0].found ? bump_tree[0].poc : '0;
    oldest_found <= oldest_tree[0].found;
    oldest_entry <= oldest_tree[0].found ? oldest_tree[0].entry : '0;
    oldest_long_found <= long_tree[0].found;
    oldest_long_entry <= long_tree[0].found ? long_tree[0].entry : '0;
    recent_found <= recent_tree[0].found;
    recent_entry <= recent_tree[0].found ? recent_tree[0].entry : '0;
    free_entry_found <= entry_tree[0].found;
    free_entry <= entry_tree[0].found ? entry_tree[0].index : '0;
    free_found <= entry_tree[0].found && slot_tree[0].found;
    free_slot <= slot_tree[0].found ? slot_tree[0].index : '0;
    any_pending <= (out_wait | ~recon | desc_wait | released) != '0;
  end

endmodule
