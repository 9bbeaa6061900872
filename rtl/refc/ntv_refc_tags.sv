// Reference cache tags, pins and block reads
module ntv_refc_tags
  import ntv_pkg::*;
  import ntv_refc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [MB_COLS_W-1:0] page_cols,
    input ctx_t ctx,
    input job_t job,

    // Windows from the walk
    input logic req_valid,
    output logic req_ready,
    input win_req_t req,

    // Windows with the ways of their lines to the serve stage
    output logic  desc_valid,
    input  logic  desc_ready,
    output desc_t desc,

    // A window has been sent, in window order
    input logic release_valid,

    // Line state and fills for the serve stage
    output logic [BANKS-1:0][LINES-1:0] line_ready,
    output logic fill_valid,
    output logic [BANK_W-1:0] fill_bank,
    output logic [LINE_W-1:0] fill_line,
    output logic [2*AXI_DATA_W-1:0] fill_data,

    // Block reads
    output logic  rd_valid,
    input  logic  rd_ready,
    output addr_t rd_addr,
    output ctx_t  rd_ctx,
    output job_t  rd_job,
    output logic  rd_pending,
    input  logic  rsp_valid,
    input  logic  rsp_last,
    input  beat_t rsp_data
);

  localparam int unsigned ROW_GROUP = 4;
  localparam int unsigned LOOKUPS = ROW_GROUP * 2;
  localparam int unsigned RSP_DEPTH = 64;

  localparam int unsigned PAGE_W = 16;
  localparam int unsigned PAGE_ROW_W = 8;
  localparam int unsigned OFFSET_W = 11;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [PAGE_W-1:0] page_t;

  // One group of lookups on its way to the compare stage
  typedef struct packed {
    serve_req_t window;
    addr_t base;
    logic first;
    logic last;
    logic [LOOKUPS-1:0] used;
    logic [LOOKUPS-1:0][2:0] slot;
    logic [LOOKUPS-1:0][1:0] col_slot;
    logic [LOOKUPS-1:0][BANK_W-1:0] bank;
    set_t [LOOKUPS-1:0] set;
    line_tag_t [LOOKUPS-1:0] tag;
    page_t [LOOKUPS-1:0] page;
    logic [LOOKUPS-1:0][OFFSET_W-1:0] offset;
  } group_t;

  // Line state, by bank, set and way
  logic [BANKS-1:0][SETS-1:0][WAYS-1:0] valid;
  line_tag_t [BANKS-1:0][SETS-1:0][WAYS-1:0] tags;
  window_number_t [BANKS-1:0][SETS-1:0][WAYS-1:0] last_use;
  logic [BANKS-1:0][SETS-1:0][WAYS-1:0] held;
  logic [SET_W-1:0] scrub_set;
  way_t [BANKS-1:0][SETS-1:0][WAYS-1:0] rank;
  window_number_t alloc_serial;
  window_number_t release_serial;
  logic draining;

  // Rows of the window, in order, or for parity-split reads each parity's rows in slots 0-3 and 4-7
  /* verilator lint_off UNUSEDSIGNAL */  // the row fields of the window are all it needs
  function automatic logic [ROW_SLOTS-1:0] rows_of(input win_req_t w);
    logic [ROW_SLOTS-1:0] mask;
    mask = '0;
    for (int i = 0; i < ROW_SLOTS; i++) begin
      if (w.order != ORDER_SPLIT) begin
        mask[i] = (w.row_first + COORD_W'(i) <= w.row_last);
      end else if (i < 4) begin
        mask[i] = w.parity_used[0] && (w.field_first[0] + COORD_W'(i) <= w.field_last[0]);
      end else begin
        mask[i] = w.parity_used[1] && (w.field_first[1] + COORD_W'(i - 4) <= w.field_last[1]);
      end
    end
    return mask;
  endfunction

  // Fields the serve stage needs
  function automatic serve_req_t serve_of(input win_req_t w);
    serve_req_t s;
    s.chroma = w.chroma;
    s.list = w.list;
    s.block = w.block;
    s.width4 = w.width4;
    s.height4 = w.height4;
    s.pred_flags = w.pred_flags;
    s.ref_idx = w.ref_idx;
    s.mv = w.mv;
    s.last_of_mb = w.last_of_mb;
    s.order = w.order;
    s.slot = w.slot;
    s.origin_x = w.origin_x;
    s.origin_y = w.origin_y;
    s.col_first = w.col_first[7:0];
    s.columns = 2'(w.col_last - w.col_first);
    s.row_first = w.row_first[9:0];
    s.field_first[0] = w.field_first[0][8:0];
    s.field_first[1] = w.field_first[1][8:0];
    return s;
  endfunction

  // Page row of a block row in either plane and line order
  function automatic coord_t page_row_of(input logic chroma, input order_e order,
                                         input coord_t row);
    coord_t page_row;
    if (order == ORDER_FRAME) begin
      page_row = chroma ? (row >> 2) : (row >> 3);
    end else begin
      page_row = chroma ? (row >> 1) : (row >> 2);
    end
    return page_row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row slot of row k of a group. Frame and field reads take four consecutive block rows per
  // group and parity-split reads two rows of each parity, so the rows of a group differ in phase.
  function automatic logic [2:0] slot_of(input logic split, input logic group, input logic [1:0] k);
    return split ? {k[1], group, k[0]} : {group, k};
  endfunction

  // ------------------------------------------------------------------
  // Take windows through a two-entry intake, so that no ready crosses back into the walk
  // ------------------------------------------------------------------
  logic intake_room;
  logic next_valid;
  win_req_t next;
  logic [1:0] intake_count;
  logic take;

  ntv_fifo #(
      .WIDTH($bits(win_req_t)),
      .DEPTH(2)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n && !clear),
      .in_valid(req_valid),
      .in_ready(intake_room),
      .in_data(req),
      .out_valid(next_valid),
      .out_ready(take),
      .out_data(next),
      .count(intake_count)
  );

  assign req_ready = rst_n && intake_room && !clear;

  // Plan the rows and the first page of a window as the walk takes it, so that the page
  // multiply runs once per window and not in the lookup path
  logic [ROW_SLOTS-1:0] plan_rows;
  coord_t [ROW_SLOTS-1:0] plan_index;
  logic [ROW_SLOTS-1:0][1:0] plan_delta;
  page_t plan_page;

  always_comb begin
    coord_t [ROW_SLOTS-1:0] page_row;
    coord_t first_row;
    logic [PAGE_ROW_W-1:0] first_row_short;
    plan_rows = rows_of(next);
    for (int i = 0; i < ROW_SLOTS; i++) begin
      plan_index[i] = (next.order != ORDER_SPLIT) ? next.row_first + COORD_W'(i)
          : next.field_first[i/4] + COORD_W'(i % 4);
      page_row[i] = page_row_of(next.chroma, next.order, plan_index[i]);
    end

    // Start a parity-split window at the lower page row of the parities it uses
    first_row = page_row[0];
    if (next.order == ORDER_SPLIT && (!next.parity_used[0]
        || (next.parity_used[1] && page_row[4] < page_row[0]))) begin
      first_row = page_row[4];
    end
    for (int i = 0; i < ROW_SLOTS; i++) begin
      plan_delta[i] = 2'(page_row[i] - first_row);
    end
    first_row_short = PAGE_ROW_W'(first_row);
    plan_page = PAGE_W'(first_row_short) * PAGE_W'(page_cols) + PAGE_W'(next.col_first >> 1);
  end

  // ------------------------------------------------------------------
  // Walk the window in at most two row groups of four lookup rows, each in two column passes
  // when the window spans three block columns, because the outer two share a bank
  // ------------------------------------------------------------------
  logic active;
  logic first_group;
  logic group;
  logic pass;
  win_req_t cur;
  logic [ROW_SLOTS-1:0] row_mask;
  coord_t [ROW_SLOTS-1:0] row_index;
  logic [ROW_SLOTS-1:0][1:0] row_delta;
  page_t first_page;
  logic [COL_SLOTS-1:0][7:0] cols;
  logic second_column;
  logic three_columns;
  logic upper_rows;
  logic last_group;
  logic advance;
  logic walk_free;
  logic group_room;

  assign last_group = (group || !upper_rows) && (pass || !three_columns);
  assign advance = active && group_room && !clear;
  assign walk_free = !active || (advance && last_group);
  assign take = next_valid && walk_free && !draining && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      first_group <= 1'b0;
      group <= 1'b0;
      pass <= 1'b0;
    end else begin
      if (advance) begin
        first_group <= 1'b0;
        if (!pass && three_columns) begin
          pass <= 1'b1;
        end else begin
          pass  <= 1'b0;
          group <= 1'b1;
          if (last_group) begin
            active <= 1'b0;
          end
        end
      end
      if (take) begin
        active <= 1'b1;
        first_group <= 1'b1;
        group <= 1'b0;
        pass <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      cur <= next;
      row_mask <= plan_rows;
      row_index <= plan_index;
      row_delta <= plan_delta;
      first_page <= plan_page;
      for (int j = 0; j < COL_SLOTS; j++) begin
        cols[j] <= next.col_first[7:0] + 8'(j);
      end
      second_column <= (next.col_last != next.col_first);
      three_columns <= (next.col_last == next.col_first + COORD_W'(2));
      upper_rows <= (plan_rows & ((next.order == ORDER_SPLIT) ? 8'hcc : 8'hf0)) != '0;
    end
  end

  // ------------------------------------------------------------------
  // Find the bank, set, tag and page of each lookup of the group
  // ------------------------------------------------------------------
  group_t look;
  page_t [3:0] delta_pages;

  assign delta_pages[0] = '0;
  assign delta_pages[1] = PAGE_W'(page_cols);
  assign delta_pages[2] = PAGE_W'(page_cols) << 1;
  assign delta_pages[3] = PAGE_W'(page_cols) + (PAGE_W'(page_cols) << 1);

  always_comb begin
    look.window = serve_of(cur);
    look.base   = cur.base;
    look.first  = first_group;
    look.last   = last_group;
    for (int u = 0; u < LOOKUPS; u++) begin
      logic [2:0] slot;
      logic [2:0] block_row;
      logic [1:0] col_slot;
      logic parity;
      logic [1:0] col_page;
      coord_t row;
      logic [7:0] col;

      // Block row of the lookup in either plane and line order
      slot = slot_of(cur.order == ORDER_SPLIT, group, 2'(u / 2));
      parity = (cur.order == ORDER_SPLIT) ? slot[2] : cur.parity;
      row = row_index[slot];
      if (!cur.chroma) begin
        block_row = (cur.order == ORDER_FRAME) ? row[2:0] : {parity, row[1:0]};
      end else begin
        block_row = (cur.order == ORDER_FRAME) ? {1'b0, row[1:0]} : {1'b0, parity, row[0]};
      end

      col_slot = pass ? 2'd2 : 2'(u % 2);
      col = cols[col_slot];
      col_page = (col_slot == 2'd0) ? 2'd0 : ((col_slot == 2'd1) ? {1'b0, cur.col_first[0]} : 2'd1);
      look.used[u] = row_mask[slot] && ((u % 2 == 0) || (!pass && second_column));
      look.slot[u] = slot;
      look.col_slot[u] = col_slot;
      look.bank[u] = {col[0], row_phase(cur.order, row, parity)};
      look.set[u] = set_of(col[2:1], row_high(cur.order, row), cur.slot, cur.chroma);
      look.tag[u] = {
        cur.slot,
        cur.chroma,
        (cur.order != ORDER_FRAME) && parity,
        cur.order == ORDER_FIELD,
        col[7:3],
        row_key(cur.order, row)
      };
      look.page[u] = first_page + delta_pages[row_delta[slot]] + PAGE_W'(col_page);
      look.offset[u] = (cur.chroma ? OFFSET_W'(PAGE_CHROMA_OFFSET) : '0)
          + (OFFSET_W'({block_row, col[0]}) << 6);
    end
  end

  // Groups wait in a two-entry queue, so the commit of a group does not reach back into the walk
  logic geo_valid;
  group_t geo;
  logic [1:0] group_count;
  logic cmp_load;

  ntv_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(2)
  ) u_groups (
      .clk(clk),
      .rst_n(rst_n && !clear),
      .in_valid(advance),
      .in_ready(group_room),
      .in_data(look),
      .out_valid(geo_valid),
      .out_ready(cmp_load),
      .out_data(geo),
      .count(group_count)
  );

  // ------------------------------------------------------------------
  // Compare the sets for hits and victims, then commit the group in one cycle
  // ------------------------------------------------------------------
  logic cmp_valid;
  serve_req_t cmp_window;
  addr_t cmp_base;
  logic cmp_first;
  logic cmp_last;
  logic [LOOKUPS-1:0] cmp_used;
  logic [LOOKUPS-1:0][2:0] cmp_slot;
  logic [LOOKUPS-1:0][1:0] cmp_col_slot;
  logic [LOOKUPS-1:0][BANK_W-1:0] cmp_bank;
  set_t [LOOKUPS-1:0] cmp_set;
  addr_t [LOOKUPS-1:0] cmp_addr;
  logic [BANKS-1:0] bank_used;
  set_t [BANKS-1:0] bank_set;
  line_tag_t [BANKS-1:0] bank_tag;
  logic [BANKS-1:0] bank_hit;
  logic [BANKS-1:0] bank_victim;
  way_t [BANKS-1:0] bank_victim_way;
  way_t [BANKS-1:0] bank_way;
  logic [LOOKUPS-1:0] cmp_hit;
  logic [LOOKUPS-1:0] cmp_victim;
  way_t [LOOKUPS-1:0] cmp_victim_way;
  way_t [LOOKUPS-1:0] cmp_way;
  window_number_t in_flight;
  way_map_t map;
  way_map_t map_next;
  logic row_ok;
  logic commit;

  assign cmp_load = geo_valid && (!cmp_valid || commit);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cmp_valid <= 1'b0;
    end else if (cmp_load) begin
      cmp_valid <= 1'b1;
    end else if (commit) begin
      cmp_valid <= 1'b0;
    end
  end

  // Each lookup of a group has its own bank, so the compare stage works bank by bank
  logic [BANKS-1:0] owner_used;
  set_t [BANKS-1:0] owner_set;
  line_tag_t [BANKS-1:0] owner_tag;

  always_comb begin
    owner_used = '0;
    owner_set  = '0;
    owner_tag  = '0;
    for (int u = 0; u < LOOKUPS; u++) begin
      if (geo.used[u]) begin
        owner_used[geo.bank[u]] = 1'b1;
        owner_set[geo.bank[u]]  = geo.set[u];
        owner_tag[geo.bank[u]]  = geo.tag[u];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_load) begin
      bank_used <= owner_used;
      bank_set <= owner_set;
      bank_tag <= owner_tag;
      cmp_window <= geo.window;
      cmp_base <= geo.base;
      cmp_first <= geo.first;
      cmp_last <= geo.last;
      cmp_used <= geo.used;
      cmp_slot <= geo.slot;
      cmp_col_slot <= geo.col_slot;
      cmp_bank <= geo.bank;
      cmp_set <= geo.set;
      for (int u = 0; u < LOOKUPS; u++) begin
        cmp_addr[u] <= geo.base + addr_t'({geo.page[u], geo.offset[u]});
      end
    end
  end

  // A line is pinned while a window in flight, the current one included, last used it
  assign in_flight = alloc_serial - release_serial;

  function automatic logic pinned(input window_number_t use_serial, input window_number_t released,
                                  input window_number_t flight);
    return window_number_t'(use_serial - released) <= flight;
  endfunction

  // The previous group's line writes land one cycle after its compare, so its line in a set
  // that this group compares too is taken from the write stage: that way holds the previous
  // group's block and is pinned by its window, whatever the line state still shows
  logic write_valid;
  logic [BANKS-1:0] write_used;
  set_t [BANKS-1:0] write_set;
  way_t [BANKS-1:0] write_way;
  logic [BANKS-1:0] write_hit;
  line_tag_t [BANKS-1:0] write_tag;
  window_number_t write_serial;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic found;
      logic forward;
      logic [WAYS-1:0] line_valid;
      logic [WAYS-1:0] line_free;
      way_t oldest;
      way_t hit_way;
      set_t s;
      s = bank_set[b];
      forward = write_valid && write_used[b] && (write_set[b] == s);

      // Look for a hit in the set's four ways
      bank_hit[b] = 1'b0;
      hit_way = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (forward && way_t'(w) == write_way[b]) begin
          line_valid[w] = 1'b1;
          line_free[w]  = 1'b0;
          if (write_tag[b] == bank_tag[b]) begin
            bank_hit[b] = 1'b1;
            hit_way = way_t'(w);
          end
        end else begin
          line_valid[w] = valid[b][s][w];
          line_free[w]  = !(held[b][s][w] && pinned(last_use[b][s][w], release_serial, in_flight));
          if (valid[b][s][w] && tags[b][s][w] == bank_tag[b]) begin
            bank_hit[b] = 1'b1;
            hit_way = way_t'(w);
          end
        end
      end

      // Pick an empty way, else the least recently used way without pins
      found = 1'b0;
      oldest = '0;
      bank_victim_way[b] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (line_valid[w] && line_free[w] && (!found || rank[b][s][w] > oldest)) begin
          found = 1'b1;
          oldest = rank[b][s][w];
          bank_victim_way[b] = way_t'(w);
        end
      end
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (!line_valid[w]) begin
          found = 1'b1;
          bank_victim_way[b] = way_t'(w);
        end
      end
      bank_victim[b] = found;
      bank_way[b] = bank_hit[b] ? hit_way : bank_victim_way[b];
    end
  end

  // Return the bank results to the lookups
  always_comb begin
    for (int u = 0; u < LOOKUPS; u++) begin
      cmp_hit[u] = bank_hit[cmp_bank[u]];
      cmp_victim[u] = bank_victim[cmp_bank[u]];
      cmp_victim_way[u] = bank_victim_way[cmp_bank[u]];
      cmp_way[u] = bank_way[cmp_bank[u]];
    end
  end

  // Misses wait here for the read port, so a group commits only when they have left. The queued
  // misses are therefore all of the last group to commit, and one context and job serve them.
  logic [LOOKUPS-1:0] miss_valid;
  addr_t [LOOKUPS-1:0] miss_addr;
  logic [LOOKUPS-1:0][BANK_W-1:0] miss_bank;
  logic [LOOKUPS-1:0][LINE_W-1:0] miss_line;
  ctx_t miss_ctx;
  job_t miss_job;
  logic [2:0] miss_pick;
  logic rd_take;
  logic rd_held;
  logic rsp_room;
  logic misses_clear;

  always_comb begin
    miss_pick = '0;
    for (int u = LOOKUPS - 1; u >= 0; u--) begin
      if (miss_valid[u]) begin
        miss_pick = 3'(u);
      end
    end
  end

  assign rd_valid = rst_n && (miss_valid != '0) && rsp_room;
  assign rd_addr = miss_addr[miss_pick];
  assign rd_ctx = miss_ctx;
  assign rd_job = miss_job;
  assign rd_take = rd_valid && rd_ready;
  assign rd_held = rd_valid && !rd_ready;
  assign rd_pending = (miss_valid != '0);
  assign misses_clear = (miss_valid == '0)
      || (rd_take && ((miss_valid & ~(LOOKUPS'(1) << miss_pick)) == '0));

  always_comb begin
    row_ok = cmp_valid && misses_clear && (!cmp_last || !desc_valid || desc_ready);
    for (int u = 0; u < LOOKUPS; u++) begin
      if (cmp_used[u] && !cmp_hit[u] && !cmp_victim[u]) begin
        row_ok = 1'b0;
      end
    end
  end

  assign commit = row_ok && !clear;

  // New misses of the group, for the address assertion
  logic [LOOKUPS-1:0] miss_new;

  assign miss_new = commit ? (cmp_used & ~cmp_hit) : '0;

  // Ways of the window's lines
  always_comb begin
    map_next = cmp_first ? '0 : map;
    for (int u = 0; u < LOOKUPS; u++) begin
      if (cmp_used[u]) begin
        map_next[cmp_slot[u]][cmp_col_slot[u]] = cmp_way[u];
      end
    end
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      miss_valid <= '0;
    end else begin
      if (desc_valid && desc_ready) begin
        desc_valid <= 1'b0;
      end
      if (rd_take) begin
        miss_valid[miss_pick] <= 1'b0;
      end

      // Drop the queued misses on a clear, except one offered to the read port, which cannot
      // withdraw a request
      if (clear) begin
        desc_valid <= 1'b0;
        miss_valid <= rd_held ? (LOOKUPS'(1) << miss_pick) : '0;
      end else if (commit) begin
        map <= map_next;
        miss_ctx <= ctx;
        miss_job <= job;
        for (int u = 0; u < LOOKUPS; u++) begin
          if (cmp_used[u] && !cmp_hit[u]) begin
            miss_valid[u] <= 1'b1;
            miss_addr[u]  <= cmp_addr[u];
            miss_bank[u]  <= cmp_bank[u];
            miss_line[u]  <= {cmp_set[u], cmp_victim_way[u]};
          end
        end
        if (cmp_last) begin
          desc_valid <= 1'b1;
          desc <= '{req: cmp_window, ways: map_next};
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Update the line state a cycle after the group commits, so that no line write depends on
  // the compare of the same cycle
  // ------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      write_used <= bank_used;
      write_set <= bank_set;
      write_way <= bank_way;
      write_hit <= bank_hit;
      write_tag <= bank_tag;
      write_serial <= alloc_serial;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      held <= '0;
      scrub_set <= '0;
      line_ready <= '0;
      alloc_serial <= '0;
      release_serial <= '0;
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            rank[b][s][w] <= way_t'(w);
          end
        end
      end
    end else begin
      if (release_valid) begin
        release_serial <= release_serial + 1'b1;
      end

      // Drop the hold of lines whose windows have all been released, one set of every bank
      // per cycle, long before their window numbers can wrap into the range in flight
      scrub_set <= scrub_set + 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (!pinned(last_use[b][scrub_set][w], release_serial, in_flight)) begin
            held[b][scrub_set][w] <= 1'b0;
          end
        end
      end

      if (commit && cmp_last) begin
        alloc_serial <= alloc_serial + 1'b1;
      end
      if (write_valid) begin
        for (int b = 0; b < BANKS; b++) begin
          if (write_used[b]) begin
            last_use[b][write_set[b]][write_way[b]] <= write_serial;
            held[b][write_set[b]][write_way[b]] <= 1'b1;
            for (int w = 0; w < WAYS; w++) begin
              if (way_t'(w) == write_way[b]) begin
                rank[b][write_set[b]][w] <= '0;
              end else if (rank[b][write_set[b]][w] < rank[b][write_set[b]][write_way[b]]) begin
                rank[b][write_set[b]][w] <= rank[b][write_set[b]][w] + 1'b1;
              end
            end
            if (!write_hit[b]) begin
              tags[b][write_set[b]][write_way[b]] <= write_tag[b];
              valid[b][write_set[b]][write_way[b]] <= 1'b1;
              line_ready[b][{write_set[b], write_way[b]}] <= 1'b0;
            end
          end
        end
      end
      if (fill_valid) begin
        line_ready[fill_bank][fill_line] <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Responses fill lines in request order, a cycle after their last beat
  // ------------------------------------------------------------------
  logic [BANK_W+LINE_W-1:0] rsp_tag;
  logic rsp_tag_valid;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  beat_t first_beat;

  ntv_fifo #(
      .WIDTH(BANK_W + LINE_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_take),
      .in_ready(rsp_room),
      .in_data({miss_bank[miss_pick], miss_line[miss_pick]}),
      .out_valid(rsp_tag_valid),
      .out_ready(rsp_valid && rsp_last),
      .out_data(rsp_tag),
      .count(rsp_count)
  );

  always_ff @(posedge clk) begin
    if (rsp_valid && !rsp_last) begin
      first_beat <= rsp_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= rsp_valid && rsp_last && rsp_tag_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && rsp_last) begin
      fill_bank <= rsp_tag[LINE_W+:BANK_W];
      fill_line <= rsp_tag[LINE_W-1:0];
      fill_data <= {rsp_data, first_beat};
    end
  end

  // Reads issued or offered before a clear still return, so no line is handed out until they have
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else if (clear) begin
      draining <= 1'b1;
    end else if (rsp_count == '0 && miss_valid == '0 && !fill_valid) begin
      draining <= 1'b0;
    end
  end

  // Queue counts the walk does not need
  logic unused;
  assign unused = ^{intake_count, group_count};

endmodule
