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

    // Windows with their lines to the serve stage
    output logic  desc_valid,
    input  logic  desc_ready,
    output desc_t desc,

    // Lines released after their window was sent
    input logic release_valid,
    input entry_map_t release_map,

    // Line state for the serve stage
    output logic [BANKS-1:0][WAYS-1:0] line_ready,
    output logic fill_valid,
    output logic [BANK_W-1:0] fill_bank,
    output logic [WAY_W-1:0] fill_way,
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

  localparam int unsigned TAG_W = SLOT_W + 1 + 8 + KEY_W;
  // Every window in flight can pin a line: the queue of 128 and the stages around it
  localparam int unsigned PIN_W = 8;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned RSP_DEPTH = 64;

  typedef logic [TAG_W-1:0] tag_t;

  localparam int unsigned ROW_GROUP = 3;
  localparam int unsigned LOOKUPS = ROW_GROUP * COL_SLOTS;

  // Line state
  logic [BANKS-1:0][WAYS-1:0] valid;
  logic [BANKS-1:0][WAYS-1:0][PIN_W-1:0] pins;
  logic [BANKS-1:0][WAYS-1:0][STAMP_W-1:0] stamp;
  tag_t [BANKS-1:0][WAYS-1:0] tags;
  logic [STAMP_W-1:0] now;
  logic draining;

  // Rows of the window: frame rows in order, or each parity's field rows in slots 0-3 and 4-7
  /* verilator lint_off UNUSEDSIGNAL */  // the row fields of the window are all it needs
  function automatic logic [ROW_SLOTS-1:0] rows_of(input win_req_t w);
    logic [ROW_SLOTS-1:0] mask;
    mask = '0;
    for (int i = 0; i < ROW_SLOTS; i++) begin
      if (w.frame_order) begin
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

  // ------------------------------------------------------------------
  // Row walk: up to three rows per cycle, the current one and the next two of the window.
  // The third joins only when its row phase differs from the other two, so that every
  // lookup of the group has its own bank.
  // ------------------------------------------------------------------
  logic active;
  logic first_group;
  win_req_t cur;
  logic [ROW_SLOTS-1:0] row_mask;
  logic [2:0] row;
  logic [ROW_SLOTS-1:0] req_rows;
  logic [ROW_SLOTS-1:0] rows_after;
  logic [ROW_SLOTS-1:0] rows_after_second;
  logic [ROW_SLOTS-1:0] rows_after_last;
  logic [ROW_GROUP-1:0][2:0] group_row;
  logic [ROW_GROUP-1:0] group_used;
  logic [ROW_GROUP-1:0] group_parity;
  coord_t [ROW_GROUP-1:0] group_index;
  logic [ROW_GROUP-1:0][1:0] group_phase;
  logic [2:0] last_row;
  logic more_rows;
  logic advance;
  logic geo_free;

  assign req_rows = rows_of(req);
  assign rows_after = row_mask & ~((ROW_SLOTS'(2) << row) - 1'b1);
  assign rows_after_second = row_mask & ~((ROW_SLOTS'(2) << group_row[1]) - 1'b1);
  assign group_row[0] = row;
  assign group_row[1] = lowest(rows_after);
  assign group_row[2] = lowest(rows_after_second);

  always_comb begin
    for (int k = 0; k < ROW_GROUP; k++) begin
      group_parity[k] = group_row[k][2];
      group_index[k] = cur.frame_order ? cur.row_first + COORD_W'(group_row[k])
                                       : cur.field_first[group_parity[k]]
                                         + COORD_W'(group_row[k][1:0]);
      group_phase[k] = row_phase(cur.frame_order, group_index[k], group_parity[k]);
    end
  end

  assign group_used[0] = 1'b1;
  assign group_used[1] = (rows_after != '0);
  assign group_used[2] = group_used[1] && (rows_after_second != '0)
      && (group_phase[2] != group_phase[0]) && (group_phase[2] != group_phase[1]);
  assign last_row = group_used[2] ? group_row[2] : (group_used[1] ? group_row[1] : group_row[0]);
  assign rows_after_last = row_mask & ~((ROW_SLOTS'(2) << last_row) - 1'b1);
  assign more_rows = (rows_after_last != '0);
  assign advance = active && geo_free && !clear;
  assign req_ready = rst_n && !draining && !clear && (!active || (advance && !more_rows));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
    end else begin
      if (advance) begin
        row <= lowest(rows_after_last);
        first_group <= 1'b0;
        if (!more_rows) begin
          active <= 1'b0;
        end
      end
      if (req_valid && req_ready) begin
        active <= 1'b1;
        first_group <= 1'b1;
        cur <= req;
        row_mask <= req_rows;
        row <= lowest(req_rows);
      end
    end
  end

  // ------------------------------------------------------------------
  // Geometry stage: bank, tag and address of each lookup of the group
  // ------------------------------------------------------------------
  logic geo_valid;
  win_req_t geo_req;
  logic geo_first;
  logic geo_last;
  logic [ROW_GROUP-1:0][2:0] geo_row;
  logic [LOOKUPS-1:0] geo_used;
  logic [LOOKUPS-1:0][BANK_W-1:0] geo_bank;
  tag_t [LOOKUPS-1:0] geo_tag;
  addr_t [LOOKUPS-1:0] geo_addr;
  logic [LOOKUPS-1:0] look_used;
  logic [LOOKUPS-1:0][BANK_W-1:0] look_bank;
  tag_t [LOOKUPS-1:0] look_tag;
  addr_t [LOOKUPS-1:0] look_addr;
  logic cmp_load;

  always_comb begin
    for (int u = 0; u < LOOKUPS; u++) begin
      logic [KEY_W-1:0] key;
      coord_t page_row;
      logic [2:0] block_row;
      logic [15:0] page;
      logic parity;
      coord_t row_index;
      coord_t col;

      // Block row of the lookup in either plane and line order
      parity = group_parity[u/COL_SLOTS];
      row_index = group_index[u/COL_SLOTS];
      key = cur.frame_order ? KEY_W'(row_index) : KEY_W'({row_index, parity});
      if (!cur.chroma) begin
        page_row  = cur.frame_order ? (row_index >> 3) : (row_index >> 2);
        block_row = cur.frame_order ? row_index[2:0] : {parity, row_index[1:0]};
      end else begin
        page_row  = cur.frame_order ? (row_index >> 2) : (row_index >> 1);
        block_row = cur.frame_order ? {1'b0, row_index[1:0]} : {1'b0, parity, row_index[0]};
      end

      col = cur.col_first + COORD_W'(u % COL_SLOTS);
      look_used[u] = group_used[u/COL_SLOTS] && (col <= cur.col_last);
      look_bank[u] = {col[1:0], group_phase[u/COL_SLOTS]};
      look_tag[u] = {cur.slot, cur.chroma, col[7:0], key};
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
      geo_req   <= cur;
      geo_first <= first_group;
      geo_last  <= !more_rows;
      geo_row   <= group_row;
      geo_used  <= look_used;
      geo_bank  <= look_bank;
      geo_tag   <= look_tag;
      geo_addr  <= look_addr;
    end
  end

  // ------------------------------------------------------------------
  // Compare stage: hits and victims, then the group commits in one cycle
  // ------------------------------------------------------------------
  logic cmp_valid;
  win_req_t cmp_req;
  logic cmp_first;
  logic cmp_last;
  logic [ROW_GROUP-1:0][2:0] cmp_row;
  logic [LOOKUPS-1:0] col_used;
  logic [LOOKUPS-1:0][BANK_W-1:0] col_bank;
  tag_t [LOOKUPS-1:0] col_tag;
  addr_t [LOOKUPS-1:0] col_addr;
  logic [LOOKUPS-1:0] col_hit;
  logic [LOOKUPS-1:0][WAY_W-1:0] col_hit_way;
  logic [LOOKUPS-1:0] col_victim;
  logic [LOOKUPS-1:0][WAY_W-1:0] col_victim_way;
  logic [BANKS-1:0] victim_ok;
  logic [BANKS-1:0][WAY_W-1:0] victim_way;
  entry_map_t map;
  entry_map_t map_next;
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

  always_ff @(posedge clk) begin
    if (cmp_load) begin
      cmp_req   <= geo_req;
      cmp_first <= geo_first;
      cmp_last  <= geo_last;
      cmp_row   <= geo_row;
      col_used  <= geo_used;
      col_bank  <= geo_bank;
      col_tag   <= geo_tag;
      col_addr  <= geo_addr;
    end
  end

  always_comb begin
    for (int u = 0; u < LOOKUPS; u++) begin
      // Hit in the bank's ways
      col_hit[u] = 1'b0;
      col_hit_way[u] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (valid[col_bank[u]][w] && tags[col_bank[u]][w] == col_tag[u]) begin
          col_hit[u] = 1'b1;
          col_hit_way[u] = WAY_W'(w);
        end
      end

      // Victim chosen in the previous cycle, still without pins
      col_victim[u] = victim_ok[col_bank[u]] && (pins[col_bank[u]][victim_way[col_bank[u]]] == '0);
      col_victim_way[u] = victim_way[col_bank[u]];
    end
  end

  // Pick each bank's victim a cycle ahead: an empty way, else the least recently used way
  // without pins. A victim taken or pinned meanwhile fails the check above and the group waits.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      victim_ok <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic found;
        logic [WAY_W-1:0] way;
        logic [STAMP_W-1:0] oldest;
        found  = 1'b0;
        way    = '0;
        oldest = '1;
        for (int w = 0; w < WAYS; w++) begin
          if (pins[b][w] == '0 && valid[b][w] && (!found || stamp[b][w] < oldest)) begin
            found  = 1'b1;
            way    = WAY_W'(w);
            oldest = stamp[b][w];
          end
        end
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (!valid[b][w] && pins[b][w] == '0) begin
            found = 1'b1;
            way   = WAY_W'(w);
          end
        end
        victim_ok[b]  <= found;
        victim_way[b] <= way;
      end
    end
  end

  // Misses wait here for the read port, so a group commits only when they have left
  logic [LOOKUPS-1:0] miss_valid;
  addr_t [LOOKUPS-1:0] miss_addr;
  logic [LOOKUPS-1:0][BANK_W-1:0] miss_bank;
  logic [LOOKUPS-1:0][WAY_W-1:0] miss_way;
  logic [3:0] miss_pick;
  logic rd_take;
  logic rsp_room;
  logic misses_clear;

  always_comb begin
    miss_pick = '0;
    for (int u = LOOKUPS - 1; u >= 0; u--) begin
      if (miss_valid[u]) begin
        miss_pick = 4'(u);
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
      if (col_used[u] && !col_hit[u] && !col_victim[u]) begin
        row_ok = 1'b0;
      end
    end
  end

  assign commit = row_ok && !clear;

  // New misses of the group, for the address assertion
  logic [LOOKUPS-1:0] miss_new;

  assign miss_new = commit ? (col_used & ~col_hit) : '0;

  // Entries of the window with the group's lines
  always_comb begin
    map_next = cmp_first ? '0 : map;
    for (int u = 0; u < LOOKUPS; u++) begin
      if (col_used[u]) begin
        map_next[cmp_row[u/COL_SLOTS]][u%COL_SLOTS] = '{
            used: 1'b1,
            bank: col_bank[u],
            way: col_hit[u] ? col_hit_way[u] : col_victim_way[u]
        };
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

      // Queued misses still go out on a clear, because a read port cannot withdraw a request
      if (clear) begin
        desc_valid <= 1'b0;
      end else if (commit) begin
        map <= map_next;
        for (int u = 0; u < LOOKUPS; u++) begin
          if (col_used[u] && !col_hit[u]) begin
            miss_valid[u] <= 1'b1;
            miss_addr[u]  <= col_addr[u];
            miss_bank[u]  <= col_bank[u];
            miss_way[u]   <= col_victim_way[u];
          end
        end
        if (cmp_last) begin
          desc_valid <= 1'b1;
          desc <= '{req: cmp_req, entries: map_next};
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Line state updates
  // ------------------------------------------------------------------
  logic [BANKS-1:0][WAYS-1:0][PIN_W-1:0] pin_inc;
  logic [BANKS-1:0][WAYS-1:0][PIN_W-1:0] pin_dec;

  always_comb begin
    pin_inc = '0;
    pin_dec = '0;
    if (commit) begin
      for (int u = 0; u < LOOKUPS; u++) begin
        if (col_used[u]) begin
          pin_inc[col_bank[u]][col_hit[u]?col_hit_way[u] : col_victim_way[u]] = PIN_W'(1);
        end
      end
    end
    if (release_valid) begin
      for (int i = 0; i < ROW_SLOTS; i++) begin
        for (int j = 0; j < COL_SLOTS; j++) begin
          if (release_map[i][j].used) begin
            pin_dec[release_map[i][j].bank][release_map[i][j].way] = PIN_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      pins <= '0;
      line_ready <= '0;
      now <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < WAYS; w++) begin
          pins[b][w] <= pins[b][w] + pin_inc[b][w] - pin_dec[b][w];
        end
      end
      if (commit) begin
        now <= now + 1'b1;
        for (int u = 0; u < LOOKUPS; u++) begin
          if (col_used[u]) begin
            if (col_hit[u]) begin
              stamp[col_bank[u]][col_hit_way[u]] <= now;
            end else begin
              stamp[col_bank[u]][col_victim_way[u]] <= now;
              tags[col_bank[u]][col_victim_way[u]] <= col_tag[u];
              valid[col_bank[u]][col_victim_way[u]] <= 1'b1;
              line_ready[col_bank[u]][col_victim_way[u]] <= 1'b0;
            end
          end
        end
      end
      if (fill_valid) begin
        line_ready[fill_bank][fill_way] <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Responses fill lines in request order
  // ------------------------------------------------------------------
  logic [BANK_W+WAY_W-1:0] rsp_tag;
  logic rsp_tag_valid;
  logic [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  beat_t first_beat;

  ntv_fifo #(
      .WIDTH(BANK_W + WAY_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_take),
      .in_ready(rsp_room),
      .in_data({miss_bank[miss_pick], miss_way[miss_pick]}),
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

  assign fill_valid = rsp_valid && rsp_last && rsp_tag_valid;
  assign fill_bank  = rsp_tag[WAY_W+:BANK_W];
  assign fill_way   = rsp_tag[WAY_W-1:0];
  assign fill_data  = {rsp_data, first_beat};

  // Reads issued or queued before a clear still return, so no line is handed out until they have
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else if (clear) begin
      draining <= 1'b1;
    end else if (rsp_count == '0 && miss_valid == '0) begin
      draining <= 1'b0;
    end
  end

endmodule
