// Reference cache line state assertions
module ntv_refc_tags_check
  import ntv_pkg::*;
  import ntv_refc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [7:0] miss_new,
    input logic [7:0][BANK_W-1:0] miss_bank,
    input logic [7:0][SET_W-1:0] miss_set,
    input logic [7:0][WAY_W-1:0] miss_way,
    input logic [BANKS-1:0][SETS-1:0][WAYS-1:0] valid,
    input window_number_t [BANKS-1:0][SETS-1:0][WAYS-1:0] last_use,
    input logic [BANKS-1:0][SETS-1:0][WAYS-1:0] held,
    input window_number_t alloc_serial,
    input window_number_t release_serial,
    input logic release_valid,
    input logic fill_valid,
    input logic [BANK_W-1:0] fill_bank,
    input logic [LINE_W-1:0] fill_line,
    input logic [BANKS-1:0][LINES-1:0] line_ready,
    input logic draining,
    input logic commit,
    input logic [BANKS-1:0] bank_used,
    input logic [BANKS-1:0] bank_hit,
    input logic [BANKS-1:0][SET_W-1:0] bank_set,
    input logic [BANKS-1:0][WAY_W-1:0] bank_way,
    input line_tag_t [BANKS-1:0] bank_tag,
    input line_tag_t [BANKS-1:0][SETS-1:0][WAYS-1:0] tags,
    input logic [7:0][LINE_W-1:0] miss_line,
    input logic [7:0][BANK_W-1:0] queued_bank,
    input logic [7:0] miss_valid,
    input logic lookahead_busy,
    input logic write_valid,
    input logic [BANKS-1:0] write_used,
    input logic [BANKS-1:0] write_hit,
    input logic [BANKS-1:0][SET_W-1:0] write_set,
    input logic [BANKS-1:0][WAY_W-1:0] write_way,
    input line_tag_t [BANKS-1:0] write_tag
);

  localparam int unsigned MAX_IN_FLIGHT = 160;

  // Windows in flight stay far below the serial range, so a pin cannot be lost to a wrap
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    window_number_t'(alloc_serial - release_serial) < window_number_t'(MAX_IN_FLIGHT));

  // A window is released only after it was allocated
  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    release_valid |-> alloc_serial != release_serial);

  // A miss takes an empty line or one that no window in flight uses
  for (genvar u = 0; u < 8; u++) begin : g_miss
    a_victim_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_new[u] |-> !valid[miss_bank[u]][miss_set[u]][miss_way[u]]
        || !held[miss_bank[u]][miss_set[u]][miss_way[u]]
        || (window_number_t'(last_use[miss_bank[u]][miss_set[u]][miss_way[u]] - release_serial)
            > window_number_t'(alloc_serial - release_serial)));
  end

  // A fill lands on a line still waiting for it, unless the cache was cleared meanwhile
  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid && !draining |-> !line_ready[fill_bank][fill_line]);

  // A hit is written back to a valid line that still holds its block
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_hit_line_kept :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      write_valid && write_used[b] && write_hit[b]
        |-> valid[b][write_set[b]][write_way[b]]
          && tags[b][write_set[b]][write_way[b]] == write_tag[b]);

    // No lookup hits the old block of a line that the group ahead of it is replacing
    a_no_hit_on_replaced :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      commit && bank_used[b] && bank_hit[b] && write_valid && write_used[b] && !write_hit[b]
        && write_set[b] == bank_set[b] && write_way[b] == bank_way[b]
        |-> write_tag[b] == bank_tag[b]);

    // A miss never takes the line that the group ahead of it writes
    a_victim_not_written :
    assert property (@(posedge clk) disable iff (!rst_n || clear)
      commit && bank_used[b] && !bank_hit[b] && write_valid && write_used[b]
        && write_set[b] == bank_set[b] |-> write_way[b] != bank_way[b]);
  end

  // A set never holds one block in two ways, so a later hit cannot pick a stale copy
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w1 = 0; w1 < WAYS; w1++) begin
          for (int w2 = w1 + 1; w2 < WAYS; w2++) begin
            if (valid[b][s][w1] && valid[b][s][w2] && tags[b][s][w1] == tags[b][s][w2]) begin
              duplicate = 1'b1;
            end
          end
        end
      end
    end
  end

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  // A queued miss read targets a line that is still waiting for its fill, once the line write
  // of its group has landed
  for (genvar u = 0; u < 8; u++) begin : g_queued
    a_queued_pending :
    assert property (@(posedge clk) disable iff (!rst_n || draining)
      miss_valid[u] && !(write_valid && write_used[queued_bank[u]]
        && {write_set[queued_bank[u]], write_way[queued_bank[u]]} == miss_line[u])
        |-> !line_ready[queued_bank[u]][miss_line[u]]);
  end

  // Flush and picture start empty the lookahead: intake, walk, group queue, compare stage and
  // descriptor output
  a_lookahead_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !lookahead_busy);

endmodule

bind ntv_refc_tags ntv_refc_tags_check u_tags_check (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .miss_new(miss_new),
    .miss_bank(cmp_bank),
    .miss_set(cmp_set),
    .miss_way(cmp_victim_way),
    .valid(valid),
    .last_use(last_use),
    .held(held),
    .alloc_serial(alloc_serial),
    .release_serial(release_serial),
    .release_valid(release_valid),
    .fill_valid(fill_valid),
    .fill_bank(fill_bank),
    .fill_line(fill_line),
    .line_ready(line_ready),
    .draining(draining),
    .commit(commit),
    .bank_used(bank_used),
    .bank_hit(bank_hit),
    .bank_set(bank_set),
    .bank_way(bank_way),
    .bank_tag(bank_tag),
    .tags(tags),
    .miss_line(miss_line),
    .queued_bank(miss_bank),
    .miss_valid(miss_valid),
    .lookahead_busy(next_valid || active || geo_valid || cmp_valid || desc_valid || write_valid),
    .write_valid(write_valid),
    .write_used(write_used),
    .write_hit(write_hit),
    .write_set(write_set),
    .write_way(write_way),
    .write_tag(write_tag)
);
