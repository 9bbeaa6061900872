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
    input  logic  rsp_valid,
    input  logic  rsp_last,
    input  beat_t rsp_data
);

  localparam int unsigned ROW_GROUP = 4;
  localparam int unsigned LOOKUPS = ROW_GROUP * 2;
  localparam int unsigned RSP_DEPTH = 64;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W-1:0] set_t;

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
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest row slot of a mask
  function automatic logic [2:0] lowest(input logic [ROW_SLOTS-1:0] mask);
    logic [2:0] index;
    index = '0;
    for (int i = ROW_SLOTS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        index = 3'(i);
      end
    end
    return index;
  endfunction

  // Slots above a row slot
  function automatic logic [ROW_SLOTS-1:0] above(input logic [ROW_SLOTS-1:0] mask,
                                                 input logic [2:0] slot);
    return mask & ~((ROW_SLOTS'(2) << slot) - 1'b1);
  endfunction

  // ------------------------------------------------------------------
  // Walk the rows, up to four of distinct phase per group, with two column passes when the
  // window spans three block columns, because the outer two share a bank
  // ------------------------------------------------------------------
  logic active;
  logic first_group;
  logic pass;
  win_req_t cur;
  logic [ROW_SLOTS-1:0] row_mask;
  logic [2:0] row;
  logic three_columns;
  logic [ROW_GROUP-1:0][2:0] group_row;
  logic [ROW_GROUP-1:0] group_used;
  logic [ROW_GROUP-1:0] group_parity;
  coord_t [ROW_GROUP-1:0] group_index;
  logic [ROW_GROUP-1:0][1:0] group_phase;
  logic [2:0] last_row;
  logic [ROW_SLOTS-1:0] rows_after_last;
  logic more_rows;
  logic last_group;
  logic advance;
  logic geo_free;

  assign three_columns = (cur.col_last == cur.col_first + COORD_W'(2));

  always_comb begin
    logic [ROW_SLOTS-1:0] after;
    logic [ROW_GROUP-1:0] present;
    logic distinct;
    logic chain;
    after = above(row_mask, row);
    group_row[0] = row;
    present[0] = 1'b1;
    for (int k = 1; k < ROW_GROUP; k++) begin
      group_row[k] = lowest(after);
      present[k] = (after != '0);
      after = above(row_mask, group_row[k]);
    end
    for (int k = 0; k < ROW_GROUP; k++) begin
      group_parity[k] = (cur.order == ORDER_SPLIT) ? group_row[k][2] : cur.parity;
      group_index[k] = (cur.order != ORDER_SPLIT) ? cur.row_first + COORD_W'(group_row[k])
          : cur.field_first[group_row[k][2]] + COORD_W'(group_row[k][1:0]);
      group_phase[k] = row_phase(cur.order, group_index[k], group_parity[k]);
    end
    chain = 1'b1;
    for (int k = 0; k < ROW_GROUP; k++) begin
      distinct = 1'b1;
      for (int i = 0; i < k; i++) begin
        if (group_phase[k] == group_phase[i]) begin
          distinct = 1'b0;
        end
      end
      chain = chain && present[k] && distinct;
      group_used[k] = chain;
    end
    last_row = group_row[0];
    for (int k = 1; k < ROW_GROUP; k++) begin
      if (group_used[k]) begin
        last_row = group_row[k];
      end
    end
  end

  assign rows_after_last = above(row_mask, last_row);
  assign more_rows = (rows_after_last != '0);
  assign last_group = !more_rows && (pass || !three_columns);
  assign advance = active && geo_free && !clear;
  assign req_ready = rst_n && !draining && !clear && (!active || (advance && last_group));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      pass <= 1'b0;
      first_group <= 1'b0;
      row <= '0;
    end else begin
      if (advance) begin
        first_group <= 1'b0;
        if (!pass && three_columns) begin
          pass <= 1'b1;
        end else begin
          pass <= 1'b0;
          row  <= lowest(rows_after_last);
          if (!more_rows) begin
            active <= 1'b0;
          end
        end
      end
      if (req_valid && req_ready) begin
        active <= 1'b1;
        first_group <= 1'b1;
        pass <= 1'b0;
        cur <= req;
        row_mask <= rows_of(req);
        row <= lowest(rows_of(req));
      end
    end
  end

  // ------------------------------------------------------------------
  // Find the bank, set, tag and address of each lookup of the group
  // ------------------------------------------------------------------
  logic geo_valid;
  win_req_t geo_req;
  logic geo_first;
  logic geo_last;
  logic [LOOKUPS-1:0] geo_used;
  logic [LOOKUPS-1:0][2:0] geo_slot;
  logic [LOOKUPS-1:0][1:0] geo_col_slot;
  logic [LOOKUPS-1:0][BANK_W-1:0] geo_bank;
  set_t [LOOKUPS-1:0] geo_set;
  line_tag_t [LOOKUPS-1:0] geo_tag;
  addr_t [LOOKUPS-1:0] geo_addr;
  logic [LOOKUPS-1:0] look_used;
  logic [LOOKUPS-1:0][1:0] look_col_slot;
  logic [LOOKUPS-1:0][BANK_W-1:0] look_bank;
  set_t [LOOKUPS-1:0] look_set;
  line_tag_t [LOOKUPS-1:0] look_tag;
  addr_t [LOOKUPS-1:0] look_addr;
  logic [LOOKUPS-1:0][2:0] look_slot;
  logic cmp_load;

  always_comb begin
    for (int u = 0; u < LOOKUPS; u++) begin
      coord_t page_row;
      logic [2:0] block_row;
      logic [15:0] page;
      logic parity;
      coord_t row_index;
      coord_t col;

      // Block row of the lookup in either plane and line order
      parity = group_parity[u/2];
      row_index = group_index[u/2];
      if (!cur.chroma) begin
        page_row  = (cur.order == ORDER_FRAME) ? (row_index >> 3) : (row_index >> 2);
        block_row = (cur.order == ORDER_FRAME) ? row_index[2:0] : {parity, row_index[1:0]};
      end else begin
        page_row = (cur.order == ORDER_FRAME) ? (row_index >> 2) : (row_index >> 1);
        block_row = (cur.order == ORDER_FRAME) ? {1'b0, row_index[1:0]} : {1'b0, parity, row_index[0]};
      end

      look_col_slot[u] = pass ? 2'd2 : 2'(u % 2);
      col = cur.col_first + COORD_W'(look_col_slot[u]);
      look_used[u] = group_used[u/2] && (pass ? (u % 2 == 0) : (col <= cur.col_last));
      look_slot[u] = group_row[u/2];
      look_bank[u] = {col[0], group_phase[u/2]};
      look_set[u] = set_of(col[2:1], row_high(cur.order, row_index), cur.slot, cur.chroma);
      look_tag[u] = {
        cur.slot,
        cur.chroma,
        (cur.order != ORDER_FRAME) && parity,
        cur.order == ORDER_FIELD,
        col[7:3],
        row_key(cur.order, row_index)
      };
      page = 16'(page_row) * 16'(page_cols) + 16'(col >> 1);
      look_addr[u] = cur.base + (addr_t'(page) << 11)
          + (cur.chroma ? addr_t'(PAGE_CHROMA_OFFSET) : '0) + (addr_t'({block_row, col[0]}) << 6);
    end
  end

  assign geo_free = !geo_valid || cmp_load;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      geo_valid <= 1'b0;
    end else if (geo_free) begin
      geo_valid <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      geo_req <= cur;
      geo_first <= first_group;
      geo_last <= last_group;
      geo_used <= look_used;
      geo_slot <= look_slot;
      geo_col_slot <= look_col_slot;
      geo_bank <= look_bank;
      geo_set <= look_set;
      geo_tag <= look_tag;
      geo_addr <= look_addr;
    end
  end

  // ------------------------------------------------------------------
  // Compare the sets for hits and victims, then commit the group in one cycle
  // ------------------------------------------------------------------
  logic cmp_valid;
  win_req_t cmp_req;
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
      if (geo_used[u]) begin
        owner_used[geo_bank[u]] = 1'b1;
        owner_set[geo_bank[u]]  = geo_set[u];
        owner_tag[geo_bank[u]]  = geo_tag[u];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_load) begin
      bank_used <= owner_used;
      bank_set <= owner_set;
      bank_tag <= owner_tag;
      cmp_req <= geo_req;
      cmp_first <= geo_first;
      cmp_last <= geo_last;
      cmp_used <= geo_used;
      cmp_slot <= geo_slot;
      cmp_col_slot <= geo_col_slot;
      cmp_bank <= geo_bank;
      cmp_set <= geo_set;
      cmp_addr <= geo_addr;
    end
  end

  // A line is pinned while a window in flight, the current one included, last used it
  assign in_flight = alloc_serial - release_serial;

  function automatic logic pinned(input window_number_t use_serial, input window_number_t released,
                                  input window_number_t flight);
    return window_number_t'(use_serial - released) <= flight;
  endfunction

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic found;
      way_t oldest;
      way_t hit_way;
      set_t s;
      s = bank_set[b];

      // Look for a hit in the set's four ways
      bank_hit[b] = 1'b0;
      hit_way = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (valid[b][s][w] && tags[b][s][w] == bank_tag[b]) begin
          bank_hit[b] = 1'b1;
          hit_way = way_t'(w);
        end
      end

      // Pick an empty way, else the least recently used way without pins
      found = 1'b0;
      oldest = '0;
      bank_victim_way[b] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (valid[b][s][w] && !(held[b][s][w] && pinned(
                last_use[b][s][w], release_serial, in_flight
            )) && (!found || rank[b][s][w] > oldest)) begin
          found = 1'b1;
          oldest = rank[b][s][w];
          bank_victim_way[b] = way_t'(w);
        end
      end
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (!valid[b][s][w]) begin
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

  // Misses wait here for the read port, so a group commits only when they have left
  logic [LOOKUPS-1:0] miss_valid;
  addr_t [LOOKUPS-1:0] miss_addr;
  logic [LOOKUPS-1:0][BANK_W-1:0] miss_bank;
  logic [LOOKUPS-1:0][LINE_W-1:0] miss_line;
  logic [2:0] miss_pick;
  logic rd_take;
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
  assign rd_ctx = ctx;
  assign rd_job = job;
  assign rd_take = rd_valid && rd_ready;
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

  // Fields the serve stage needs
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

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

      // Queued misses still go out on a clear, because a read port cannot withdraw a request
      if (clear) begin
        desc_valid <= 1'b0;
      end else if (commit) begin
        map <= map_next;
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
          desc <= '{req: serve_of(cmp_req), ways: map_next};
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Update the line state
  // ------------------------------------------------------------------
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

      if (commit) begin
        if (cmp_last) begin
          alloc_serial <= alloc_serial + 1'b1;
        end
        for (int b = 0; b < BANKS; b++) begin
          if (bank_used[b]) begin
            last_use[b][bank_set[b]][bank_way[b]] <= alloc_serial;
            held[b][bank_set[b]][bank_way[b]] <= 1'b1;
            for (int w = 0; w < WAYS; w++) begin
              if (way_t'(w) == bank_way[b]) begin
                rank[b][bank_set[b]][w] <= '0;
              end else if (rank[b][bank_set[b]][w] < rank[b][bank_set[b]][bank_way[b]]) begin
                rank[b][bank_set[b]][w] <= rank[b][bank_set[b]][w] + 1'b1;
              end
            end
            if (!bank_hit[b]) begin
              tags[b][bank_set[b]][bank_way[b]] <= bank_tag[b];
              valid[b][bank_set[b]][bank_way[b]] <= 1'b1;
              line_ready[b][{bank_set[b], bank_way[b]}] <= 1'b0;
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

  // Reads issued or queued before a clear still return, so no line is handed out until they have
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else if (clear) begin
      draining <= 1'b1;
    end else if (rsp_count == '0 && miss_valid == '0 && !fill_valid) begin
      draining <= 1'b0;
    end
  end

endmodule
