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
  localparam int unsigned MID_NODES = 8;
  localparam int unsigned FIRST_MID = MID_NODES - 1;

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

    // Reduce pairs down to the middle level; a node's left child holds the lower entries
    for (int n = FIRST_LEAF - 1; n >= FIRST_MID; n--) begin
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
    for (int n = 0; n < FIRST_MID; n++) begin
      bump_tree[n] = '0;
      oldest_tree[n] = '0;
      long_tree[n] = '0;
      recent_tree[n] = '0;
      entry_tree[n] = '0;
      slot_tree[n] = '0;
      used_sum[n] = '0;
      short_sum[n] = '0;
      long_sum[n] = '0;
    end
  end

  // Register the middle level, which splits each search into two cycles
  bump_node_t [MID_NODES-1:0] bump_mid;
  wrap_node_t [MID_NODES-1:0] oldest_mid;
  serial_node_t [MID_NODES-1:0] long_mid;
  serial_node_t [MID_NODES-1:0] recent_mid;
  first_node_t [MID_NODES-1:0] entry_mid;
  first_node_t [MID_NODES-1:0] slot_mid;
  logic [MID_NODES-1:0][COUNT_W-1:0] used_mid;
  logic [MID_NODES-1:0][COUNT_W-1:0] short_mid;
  logic [MID_NODES-1:0][COUNT_W-1:0] long_mid_sum;
  logic pending_mid;

  always_ff @(posedge clk) begin
    for (int m = 0; m < MID_NODES; m++) begin
      bump_mid[m] <= bump_tree[FIRST_MID+m];
      oldest_mid[m] <= oldest_tree[FIRST_MID+m];
      long_mid[m] <= long_tree[FIRST_MID+m];
      recent_mid[m] <= recent_tree[FIRST_MID+m];
      entry_mid[m] <= entry_tree[FIRST_MID+m];
      slot_mid[m] <= slot_tree[FIRST_MID+m];
      used_mid[m] <= used_sum[FIRST_MID+m];
      short_mid[m] <= short_sum[FIRST_MID+m];
      long_mid_sum[m] <= long_sum[FIRST_MID+m];
    end
    pending_mid <= (out_wait | ~recon | desc_wait | released) != '0;
  end

  // Reduce the middle level to the roots
  bump_node_t [MID_NODES-2:0] bump_top;
  wrap_node_t [MID_NODES-2:0] oldest_top;
  serial_node_t [MID_NODES-2:0] long_top;
  serial_node_t [MID_NODES-2:0] recent_top;
  first_node_t [MID_NODES-2:0] entry_top;
  first_node_t [MID_NODES-2:0] slot_top;
  logic [MID_NODES-2:0][COUNT_W-1:0] used_top;
  logic [MID_NODES-2:0][COUNT_W-1:0] short_top;
  logic [MID_NODES-2:0][COUNT_W-1:0] long_top_sum;

  always_comb begin
    for (int n = FIRST_MID - 1; n >= 0; n--) begin
      if (2 * n + 1 >= FIRST_MID) begin
        bump_top[n] = bump_pick(bump_mid[2*n+1-FIRST_MID], bump_mid[2*n+2-FIRST_MID]);
        oldest_top[n] = wrap_pick(oldest_mid[2*n+1-FIRST_MID], oldest_mid[2*n+2-FIRST_MID]);
        long_top[n] = older_pick(long_mid[2*n+1-FIRST_MID], long_mid[2*n+2-FIRST_MID]);
        recent_top[n] = newer_pick(recent_mid[2*n+1-FIRST_MID], recent_mid[2*n+2-FIRST_MID]);
        entry_top[n] = first_pick(entry_mid[2*n+1-FIRST_MID], entry_mid[2*n+2-FIRST_MID]);
        slot_top[n] = first_pick(slot_mid[2*n+1-FIRST_MID], slot_mid[2*n+2-FIRST_MID]);
        used_top[n] = used_mid[2*n+1-FIRST_MID] + used_mid[2*n+2-FIRST_MID];
        short_top[n] = short_mid[2*n+1-FIRST_MID] + short_mid[2*n+2-FIRST_MID];
        long_top_sum[n] = long_mid_sum[2*n+1-FIRST_MID] + long_mid_sum[2*n+2-FIRST_MID];
      end else begin
        bump_top[n] = bump_pick(bump_top[2*n+1], bump_top[2*n+2]);
        oldest_top[n] = wrap_pick(oldest_top[2*n+1], oldest_top[2*n+2]);
        long_top[n] = older_pick(long_top[2*n+1], long_top[2*n+2]);
        recent_top[n] = newer_pick(recent_top[2*n+1], recent_top[2*n+2]);
        entry_top[n] = first_pick(entry_top[2*n+1], entry_top[2*n+2]);
        slot_top[n] = first_pick(slot_top[2*n+1], slot_top[2*n+2]);
        used_top[n] = used_top[2*n+1] + used_top[2*n+2];
        short_top[n] = short_top[2*n+1] + short_top[2*n+2];
        long_top_sum[n] = long_top_sum[2*n+1] + long_top_sum[2*n+2];
      end
    end
  end

  // Register the roots, which describe the inputs of two cycles before
  always_ff @(posedge clk) begin
    used_count <= used_top[0];
    short_count <= short_top[0];
    long_count <= long_top_sum[0];
    bump_found <= bump_top[0].found;
    bump_entry <= bump_top[0].found ? bump_top[0].entry : '0;
    bump_poc <= bump_top[0].found ? bump_top[0].poc : '0;
    oldest_found <= oldest_top[0].found;
    oldest_entry <= oldest_top[0].found ? oldest_top[0].entry : '0;
    oldest_long_found <= long_top[0].found;
    oldest_long_entry <= long_top[0].found ? long_top[0].entry : '0;
    recent_found <= recent_top[0].found;
    recent_entry <= recent_top[0].found ? recent_top[0].entry : '0;
    free_entry_found <= entry_top[0].found;
    free_entry <= entry_top[0].found ? entry_top[0].index : '0;
    free_found <= entry_top[0].found && slot_top[0].found;
    free_slot <= slot_top[0].found ? slot_top[0].index : '0;
    any_pending <= pending_mid;
  end

endmodule
