// Co-located motion prefetch
module ntv_mvp_col
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input pic_rec_t pic,
    input addr_t dpb_base,
    input logic [31:0] slot_bytes,
    ntv_recbc_if.sink recbc,
    input slice_param_t [SLICE_SLOTS-1:0] slice_param,
    ntv_mem_rd_if.client col_rd,

    // Macroblock in step 1; take when head_ready, outputs hold from loaded on
    input logic take,
    input logic field_mb,
    input logic bottom_mb,
    output logic head_ready,
    output logic head_waiting,
    output logic read_held,
    output logic read_pending,
    output logic loaded,
    output logic col_use,
    output logic col_frame,
    output logic col_field,
    output mv_t [15:0] col_mv,
    output col_quad_t [3:0] col_quad
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned PTR_W = ENTRY_W + 1;
  localparam int unsigned TAGS = 8;
  localparam int unsigned TAG_COUNT_W = 4;
  localparam int unsigned POC_SUM_W = 35;

  // Burst 0 and 1 of the first place, 2 and 3 of the second place (field pictures only)
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [1:0] burst;
  } tag_t;

  typedef enum logic [1:0] {
    MODE_NONE,
    MODE_SAME,
    MODE_FRAME_TO_FIELD,
    MODE_FIELD_TO_FRAME
  } mode_e;

  // Announce: every macroblock header or conceal word takes an entry
  mb_rec_t header;
  slice_param_t param;
  ref_entry_t list1_entry;
  logic announce;
  logic direct_mb;
  logic field_pic;
  logic announce_needs;

  assign header = mb_rec_t'(recbc.data);
  assign param = slice_param[recbc.slice_slot];
  assign list1_entry = ref_entry_t'(recbc.data[127:0]);
  assign field_pic = (pic.structure != FIELD_FRAME);
  assign announce = recbc.valid && (recbc.index == '0)
      && (recbc.kind == BC_MB_HEADER || recbc.kind == BC_CONCEAL);
  assign announce_needs = (recbc.kind == BC_MB_HEADER) && direct_mb && param.b_slice
      && param.has_l1 && param.col.valid;

  // Read both macroblocks of the co-located page row unless the sequence has frames only, because
  // they hold either two fields or a frame macroblock pair
  logic both_places;

  assign both_places = field_pic || !pic.frame_mbs_only;

  // The first macroblock of a B slice follows its slice record, which alone takes 56 broadcast
  // cycles. Its read is therefore started at the list 1 word, for the position the next
  // macroblock must have, and the entry is confirmed or left as an orphan when that macroblock
  // is announced.
  logic spec_word;
  logic spec_pending;
  logic [ENTRY_W-1:0] spec_entry;
  logic spec_confirm;
  logic [MB_POS_W-1:0] next_x;
  logic [MB_POS_W-1:0] next_y;

  assign spec_word = recbc.valid && (recbc.kind == BC_SLICE)
      && (recbc.index == 6'(SLICE_LIST1_WORD)) && param.b_slice && param.has_l1
      && list1_entry.valid;
  logic [MB_POS_W-1:0] spec_x;
  logic [MB_POS_W-1:0] spec_y;

  assign spec_confirm = spec_pending && announce && (recbc.kind == BC_MB_HEADER)
      && (header.mb_x == spec_x) && (header.mb_y == spec_y);

  always_ff @(posedge clk) begin
    if (spec_word) begin
      spec_x <= next_x;
      spec_y <= next_y;
    end
  end

  always_comb begin
    direct_mb = (header.mb_class == MB_B_SKIP) || (header.mb_class == MB_B_DIRECT);
    if (header.mb_class == MB_INTER && header.part == PART_8X8) begin
      for (int q = 0; q < 4; q++) begin
        if (header.sub_pred[q] == PRED_DIRECT) begin
          direct_mb = 1'b1;
        end
      end
    end
  end

  // Address stage 1: page row and macroblock place in the page
  logic a1_valid;
  logic a1_needs;
  logic [MB_POS_W-1:0] a1_mb_x;
  logic [MB_POS_W-1:0] a1_page_row;
  logic a1_bottom;
  slot_t a1_slot;
  serial_t a1_serial;
  parity_e a1_structure;
  poc_t a1_col_top;
  poc_t a1_col_bottom;

  logic a1_spec;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a1_valid <= 1'b0;
    end else begin
      a1_valid <= (announce && !spec_confirm) || spec_word;
    end
  end

  always_ff @(posedge clk) begin
    if (spec_word) begin
      a1_needs <= 1'b1;
      a1_spec <= 1'b1;
      a1_mb_x <= next_x;
      a1_page_row <= field_pic ? next_y : (next_y >> 1);
      a1_bottom <= both_places ? 1'b0 : next_y[0];
      a1_slot <= list1_entry.slot;
      a1_serial <= list1_entry.serial;
      a1_structure <= list1_entry.parity;
      a1_col_top <= list1_entry.poc_top;
      a1_col_bottom <= list1_entry.poc_bottom;
    end else begin
      a1_needs <= announce_needs;
      a1_spec <= 1'b0;
      a1_mb_x <= header.mb_x;
      a1_page_row <= field_pic ? header.mb_y : (header.mb_y >> 1);
      a1_bottom <= both_places ? 1'b0 : header.mb_y[0];
      a1_slot <= param.col_slot;
      a1_serial <= param.col.serial;
      a1_structure <= param.col.parity;
      a1_col_top <= param.col.poc_top;
      a1_col_bottom <= param.col.poc_bottom;
    end
  end

  // Position of the next macroblock, counted from the previous one in pairs when MBAFF
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_x <= '0;
      next_y <= '0;
    end else if (announce) begin
      if (pic.mbaff && !next_y[0]) begin
        next_y <= next_y + 1'b1;
      end else if (pic.mbaff && MB_COLS_W'(next_x) + 1'b1 != pic.width_mbs) begin
        next_x <= next_x + 1'b1;
        next_y <= next_y - 1'b1;
      end else if (MB_COLS_W'(next_x) + 1'b1 == pic.width_mbs) begin
        next_x <= '0;
        next_y <= next_y + 1'b1;
      end else begin
        next_x <= next_x + 1'b1;
      end
    end
  end

  // Address stage 2: page index and slot offset
  logic a2_valid;
  logic a2_needs;
  logic a2_spec;
  logic [15:0] a2_page_index;
  addr_t a2_slot_offset;
  logic [1:0] a2_place;
  serial_t a2_serial;
  parity_e a2_structure;
  logic signed [POC_SUM_W-1:0] a2_poc_sum;
  logic signed [POC_SUM_W-1:0] a2_poc_diff;
  poc_t frame_poc;
  logic [MB_COLS_W-1:0] page_cols;

  assign page_cols = (pic.width_mbs + 1'b1) >> 1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a2_valid <= 1'b0;
    end else begin
      a2_valid <= a1_valid;
    end
  end

  always_ff @(posedge clk) begin
    a2_needs <= a1_needs;
    a2_spec <= a1_spec;
    a2_page_index <= 16'(a1_page_row) * 16'(page_cols) + 16'(a1_mb_x >> 1);
    a2_slot_offset <= addr_t'(a1_slot) * addr_t'(slot_bytes);
    a2_place <= {a1_bottom, a1_mb_x[0]};
    a2_serial <= a1_serial;
    a2_structure <= a1_structure;
    a2_poc_sum <= POC_SUM_W'(a1_col_top) + POC_SUM_W'(a1_col_bottom)
        - (POC_SUM_W'(frame_poc) <<< 1);
    a2_poc_diff <= POC_SUM_W'(a1_col_top) - POC_SUM_W'(a1_col_bottom);
  end

  // The bottom field of a co-located field pair is nearer in order to a frame macroblock, or as
  // near, when (dt - db) * (dt + db) >= 0 for the distances dt and db of the two fields. Their
  // difference and sum are formed without a multiply or an absolute value to keep one adder deep.
  logic a2_bottom_nearer;

  assign a2_bottom_nearer = (a2_poc_diff == '0) || (a2_poc_sum == '0)
      || (a2_poc_diff[POC_SUM_W-1] == a2_poc_sum[POC_SUM_W-1]);

  always_ff @(posedge clk) begin
    frame_poc <= picture_order(FIELD_FRAME, pic.poc_top, pic.poc_bottom);
  end

  // Entries in announce order
  logic [PTR_W-1:0] alloc_ptr;
  logic [PTR_W-1:0] issue_ptr;
  logic [PTR_W-1:0] head_ptr;
  logic [ENTRY_W-1:0] head_entry;
  logic [ENTRY_W-1:0] issue_entry;
  logic [ENTRIES-1:0] entry_needs;
  logic [ENTRIES-1:0] entry_use;
  logic [ENTRIES-1:0] entry_orphan;
  logic orphan_pop;
  logic [ENTRIES-1:0] entry_error;
  logic [ENTRIES-1:0][1:0] entry_serial_ok;
  logic [ENTRIES-1:0][1:0] entry_intra;
  logic [ENTRIES-1:0] entry_pair_field;
  logic [ENTRIES-1:0] entry_bottom_nearer;
  parity_e [ENTRIES-1:0][1:0] entry_seen;
  logic [ENTRIES-1:0][3:0] entry_beats;
  logic [3:0] entry_full;
  addr_t [ENTRIES-1:0] entry_addr;
  serial_t [ENTRIES-1:0] entry_serial;
  parity_e [ENTRIES-1:0] entry_structure;

  assign entry_full  = both_places ? 4'd8 : 4'd4;
  assign head_entry  = head_ptr[ENTRY_W-1:0];
  assign issue_entry = issue_ptr[ENTRY_W-1:0];

  // Issue two bursts for each place that an entry reads: the macroblock's own place in a frame,
  // and both places of the page row in a field, which hold either two frame rows or two fields
  logic [1:0] issue_burst;
  logic issue_last;
  logic issue_pending;
  logic issue_fire;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic tag_in_ready;
  logic tag_valid;
  tag_t tag_head;
  logic rsp_beat;
  logic rsp_end;

  logic issue_valid;
  addr_t issue_addr;
  logic held_valid;

  assign issue_pending = (issue_ptr != alloc_ptr);
  assign issue_valid = issue_pending && entry_needs[issue_entry] && tag_in_ready && !held_valid;
  assign issue_addr = entry_addr[issue_entry] + (addr_t'(issue_burst[1]) << 8)
      + (addr_t'(issue_burst[0]) << 6);
  assign issue_last = (issue_burst == (both_places ? 2'd3 : 2'd1));
  assign issue_fire = rst_n && issue_valid && col_rd.req_ready;
  assign rsp_end = col_rd.rsp_valid && col_rd.rsp_last;

  // Keep a read that waits at a clear offered until ntv_mem takes it, because a read request
  // cannot be withdrawn. Its response is dropped with the others of the cleared picture.
  logic  held_fire;
  addr_t held_addr;
  ctx_t  held_ctx;
  job_t  held_job;

  assign held_fire = held_valid && col_rd.req_ready;
  assign read_held = held_valid;

  // Report every read that is offered or still to be issued. An early read whose slice ends the
  // picture is issued after the last macroblock has left step 1, so mvp_ready cannot cover it.
  assign read_pending = col_rd.req_valid || (issue_pending && entry_needs[issue_entry])
      || (a1_valid && a1_needs) || (a2_valid && a2_needs);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (clear && col_rd.req_valid && !col_rd.req_ready) begin
      held_valid <= 1'b1;
    end else if (held_fire) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear && col_rd.req_valid && !col_rd.req_ready) begin
      held_addr <= col_rd.req_addr;
      held_ctx  <= col_rd.req_ctx;
      held_job  <= col_rd.req_job;
    end
  end

  // Offer the held read ahead of the new picture's
  assign col_rd.req_valid = rst_n && (held_valid || issue_valid);
  assign col_rd.req_addr  = held_valid ? held_addr : issue_addr;
  assign col_rd.req_ctx   = held_valid ? held_ctx : pic.ctx;
  assign col_rd.req_job   = held_valid ? held_job : pic.job;

  ntv_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAGS)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_fire || held_fire),
      .in_ready(tag_in_ready),
      .in_data(tag_t'({issue_entry, issue_burst})),
      .out_valid(tag_valid),
      .out_ready(rsp_end),
      .out_data(tag_head),
      .count(tag_count)
  );

  // Drop the responses of bursts issued or offered before a clear
  logic [TAG_COUNT_W-1:0] drop_count;
  logic keep_beat;
  logic [ENTRY_W+2:0] buffer_wr_addr;
  logic [ENTRY_W+2:0] buffer_rd_addr;
  logic buffer_rd;
  beat_t buffer_rd_data;
  store_mb_t stored_mb;

  assign keep_beat = col_rd.rsp_valid && (drop_count == '0);
  assign buffer_wr_addr = {tag_head.entry, tag_head.burst, rsp_beat};
  assign stored_mb = store_mb_t'(col_rd.rsp_data[31:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_beat   <= 1'b0;
      drop_count <= '0;
    end else begin
      if (col_rd.rsp_valid) begin
        rsp_beat <= !col_rd.rsp_last;
      end
      if (clear) begin
        drop_count <= tag_count + TAG_COUNT_W'(col_rd.req_valid) - TAG_COUNT_W'(rsp_end);
      end else if (rsp_end && drop_count != '0) begin
        drop_count <= drop_count - 1'b1;
      end
    end
  end

  // Keep response beats by entry. Read data cannot wait, so a beat takes the one port and the
  // head entry's load reads in the cycles between beats.
  ntv_ram_sp #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(ENTRIES * 8)
  ) u_buffer (
      .clk(clk),
      .en(keep_beat || buffer_rd),
      .wr(keep_beat),
      .addr(keep_beat ? buffer_wr_addr : buffer_rd_addr),
      .wr_data(col_rd.rsp_data),
      .rd_data(buffer_rd_data)
  );

  // Pick how the head entry is used from the pictures its places hold (Table 8-6)
  logic place;
  logic own_place;
  logic [1:0] place_field;
  logic [1:0] serial_ok;
  mode_e head_mode;
  parity_e cur_parity;

  assign own_place  = field_pic ? (pic.structure == FIELD_BOTTOM) : (both_places && bottom_mb);
  assign cur_parity = field_pic ? pic.structure : (bottom_mb ? FIELD_BOTTOM : FIELD_TOP);
  assign serial_ok  = entry_serial_ok[head_entry];

  // Take the field decoding flag of a co-located pair from its top macroblock for both places,
  // because a conceal run can leave a frame bottom macroblock under a field top one
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      place_field[p] = (entry_seen[head_entry][p] != FIELD_FRAME) || entry_pair_field[head_entry];
    end
  end

  always_comb begin
    head_mode = MODE_NONE;
    place = field_pic && (entry_structure[head_entry] == FIELD_BOTTOM);
    if (entry_error[head_entry]) begin
      head_mode = MODE_NONE;
    end else if (pic.mbaff && field_mb && place_field[own_place]) begin
      place = own_place;
      head_mode = serial_ok[place] ? MODE_SAME : MODE_NONE;
    end else if (pic.mbaff && field_mb) begin
      head_mode = (serial_ok == 2'b11) ? MODE_FRAME_TO_FIELD : MODE_NONE;
    end else if (!field_pic && both_places && place_field[own_place]) begin
      place = entry_bottom_nearer[head_entry];
      head_mode = serial_ok[place] ? MODE_FIELD_TO_FRAME : MODE_NONE;
    end else if (!field_pic && both_places) begin
      place = own_place;
      head_mode = serial_ok[place] ? MODE_SAME : MODE_NONE;
    end else if (field_pic && serial_ok == 2'b11 && entry_seen[head_entry][0] == FIELD_FRAME
                 && entry_seen[head_entry][1] == FIELD_FRAME) begin
      // A field macroblock pair of an MBAFF frame gives the field of the current parity
      if (entry_pair_field[head_entry]) begin
        place = own_place;
        head_mode = MODE_SAME;
      end else begin
        head_mode = MODE_FRAME_TO_FIELD;
      end
    end else if (serial_ok[place] && entry_seen[head_entry][place] == entry_structure[head_entry]) begin
      head_mode = MODE_SAME;
    end
  end

  // Load the head entry into the output registers, one beat per cycle: the low and high
  // vectors, then the facts of the upper and lower 8x8 blocks
  logic loading;
  logic [2:0] load_count;
  logic load_data;
  logic [1:0] load_beat;
  logic take_now;
  mode_e load_mode;
  logic load_place;
  logic load_bottom;
  parity_e load_parity;
  logic [1:0] load_intra;

  assign take_now = take && head_ready && !loading;
  assign buffer_rd = loading && !load_count[2] && !keep_beat;
  assign head_ready = (head_ptr != issue_ptr) && !entry_orphan[head_entry]
      && (!entry_needs[head_entry] || entry_beats[head_entry] == entry_full);
  assign head_waiting = (head_ptr != issue_ptr) && !entry_orphan[head_entry] && !head_ready;
  assign orphan_pop = (head_ptr != issue_ptr) && entry_orphan[head_entry] && !loading
      && (entry_beats[head_entry] == entry_full);

  // Frame rows 2y and 2y + 1 give the upper and lower 8x8 blocks of a field macroblock
  always_comb begin
    logic [1:0] burst;
    logic beat;
    burst = {load_place, load_count[1]};
    beat  = load_count[0] && !load_count[1];
    if (load_mode == MODE_FRAME_TO_FIELD) begin
      burst = {load_count[0], load_count[1]};
      beat  = load_count[0] && !load_count[1];
    end
    buffer_rd_addr = {head_entry, burst, beat};
  end

  always_ff @(posedge clk) begin
    load_data <= buffer_rd;
    load_beat <= load_count[1:0];
  end

  always_ff @(posedge clk) begin
    if (take_now) begin
      col_use <= entry_needs[head_entry] && entry_use[head_entry] && (head_mode != MODE_NONE);
      col_frame <= (head_mode == MODE_FRAME_TO_FIELD);
      col_field <= (head_mode == MODE_FIELD_TO_FRAME);
      load_mode <= head_mode;
      load_place <= place;
      load_bottom <= bottom_mb;
      load_parity <= cur_parity;
      load_intra <= (head_mode == MODE_FRAME_TO_FIELD) ? entry_intra[head_entry]
          : {2{entry_intra[head_entry][place]}};
    end
    if (load_data) begin
      case (load_beat)
        2'd0: begin
          for (int k = 0; k < 8; k++) begin
            col_mv[k] <= mv_t'(buffer_rd_data[32*k+:32]);
          end

          // Rows 0 and 1 of a field macroblock give the corners of the upper frame macroblock
          if (load_mode == MODE_FIELD_TO_FRAME && !load_bottom) begin
            col_mv[10] <= mv_t'(buffer_rd_data[32*2+:32]);
            col_mv[15] <= mv_t'(buffer_rd_data[32*7+:32]);
          end
        end
        2'd1: begin
          for (int k = 0; k < 8; k++) begin
            if (!(load_mode == MODE_FIELD_TO_FRAME && !load_bottom)) begin
              col_mv[8+k] <= mv_t'(buffer_rd_data[32*k+:32]);
            end
          end

          // Rows 2 and 3 give the corners of the lower frame macroblock
          if (load_mode == MODE_FIELD_TO_FRAME && load_bottom) begin
            col_mv[0] <= mv_t'(buffer_rd_data[31:0]);
            col_mv[5] <= mv_t'(buffer_rd_data[32*5+:32]);
          end

          // Take rows 2 of the lower frame macroblock as the corner blocks 10 and 15
          if (load_mode == MODE_FRAME_TO_FIELD) begin
            col_mv[10] <= mv_t'(buffer_rd_data[31:0]);
            col_mv[15] <= mv_t'(buffer_rd_data[32*5+:32]);
          end
        end
        default: begin
          for (int q = 0; q < 4; q++) begin
            int source;
            source = (load_mode == MODE_FIELD_TO_FRAME) ? 2 * int'(load_bottom) + (q & 1) : q;
            if (load_beat[0] == 1'(q >> 1)) begin
              col_quad[q].serial <= buffer_rd_data[64*source+:16];
              col_quad[q].ref_idx <= buffer_rd_data[64*source+16+:REF_IDX_W];
              col_quad[q].parity  <= (load_mode == MODE_FRAME_TO_FIELD) ? load_parity
                  : parity_e'(buffer_rd_data[64*source+26+:2]);
              col_quad[q].motion <= buffer_rd_data[64*source+28] && !load_intra[load_beat[0]];
            end
          end
        end
      endcase
    end
  end

  // Pointers, entries and the load sequence
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      alloc_ptr <= '0;
      issue_ptr <= '0;
      head_ptr <= '0;
      issue_burst <= '0;
      entry_needs <= '0;
      entry_use <= '0;
      entry_orphan <= '0;
      spec_pending <= 1'b0;
      spec_entry <= '0;
      loading <= 1'b0;
      load_count <= '0;
      loaded <= 1'b0;
    end else begin
      loaded <= 1'b0;

      if (a2_valid) begin
        entry_needs[alloc_ptr[ENTRY_W-1:0]] <= a2_needs;
        entry_use[alloc_ptr[ENTRY_W-1:0]] <= a2_needs && !a2_spec;
        entry_orphan[alloc_ptr[ENTRY_W-1:0]] <= 1'b0;
        if (a2_spec) begin
          spec_pending <= 1'b1;
          spec_entry   <= alloc_ptr[ENTRY_W-1:0];
        end
        entry_addr[alloc_ptr[ENTRY_W-1:0]] <= dpb_base + a2_slot_offset
            + (addr_t'(a2_page_index) << 11) + addr_t'(PAGE_MOTION_OFFSET)
            + (addr_t'(a2_place) << 7);
        entry_serial[alloc_ptr[ENTRY_W-1:0]] <= a2_serial;
        entry_structure[alloc_ptr[ENTRY_W-1:0]] <= a2_structure;
        entry_bottom_nearer[alloc_ptr[ENTRY_W-1:0]] <= a2_bottom_nearer;
        alloc_ptr <= alloc_ptr + 1'b1;
      end

      if (issue_fire) begin
        issue_burst <= issue_last ? 2'd0 : issue_burst + 1'b1;
        if (issue_last) begin
          issue_ptr <= issue_ptr + 1'b1;
        end
      end else if (issue_pending && !entry_needs[issue_entry]) begin
        issue_ptr <= issue_ptr + 1'b1;
      end

      // Confirm the early read, or leave it for the pop when another word comes first
      if (spec_confirm) begin
        spec_pending <= 1'b0;
        entry_use[spec_entry] <= announce_needs;
      end else if (spec_pending && (announce || spec_word)) begin
        spec_pending <= 1'b0;
        entry_orphan[spec_entry] <= 1'b1;
      end

      if (orphan_pop) begin
        head_ptr <= head_ptr + 1'b1;
      end else if (take_now) begin
        if (entry_needs[head_entry]) begin
          loading <= 1'b1;
          load_count <= '0;
        end else begin
          loaded   <= 1'b1;
          head_ptr <= head_ptr + 1'b1;
        end
      end else if (loading) begin
        if (buffer_rd || load_count[2]) begin
          load_count <= load_count + 1'b1;
        end
        if (load_count == 3'd4) begin
          loading  <= 1'b0;
          loaded   <= 1'b1;
          head_ptr <= head_ptr + 1'b1;
        end
      end
    end
  end

  // Count beats and note the picture, serial number and intra flag of each place
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_beats <= '0;
      entry_error <= '0;
      entry_serial_ok <= '0;
    end else begin
      if (a2_valid) begin
        entry_beats[alloc_ptr[ENTRY_W-1:0]] <= '0;
        entry_error[alloc_ptr[ENTRY_W-1:0]] <= 1'b0;
        entry_serial_ok[alloc_ptr[ENTRY_W-1:0]] <= '0;
      end
      if (keep_beat) begin
        entry_beats[tag_head.entry] <= entry_beats[tag_head.entry] + 1'b1;
        if (col_rd.rsp_err) begin
          entry_error[tag_head.entry] <= 1'b1;
        end
        if (tag_head.burst[0] && rsp_beat) begin
          entry_serial_ok[tag_head.entry][tag_head.burst[1]] <=
              (stored_mb.serial == entry_serial[tag_head.entry]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keep_beat && tag_head.burst[0] && rsp_beat) begin
      entry_seen[tag_head.entry][tag_head.burst[1]]  <= parity_e'(stored_mb.structure[1:0]);
      entry_intra[tag_head.entry][tag_head.burst[1]] <= stored_mb.intra;
    end
    if (keep_beat && tag_head.burst == 2'd1 && rsp_beat) begin
      entry_pair_field[tag_head.entry] <= stored_mb.field;
    end
  end

  // Fields of other words are not needed here
  logic unused;
  assign unused = ^{tag_valid, recbc.last, header, param, stored_mb.reserved,
                    stored_mb.structure[7:2], pic, list1_entry};

endmodule
