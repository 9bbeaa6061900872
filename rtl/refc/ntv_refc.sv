// Reference cache
module ntv_refc
  import ntv_pkg::*;
  import ntv_refc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.stage sync,
    ntv_recbc_if.sink recbc,
    ntv_motion_if.sink motion,
    ntv_mem_rd_if.client ref_rd,
    ntv_refwin_if.source win,
    ntv_ctxtab_if.user ctxtab
);

  localparam int unsigned HEADER_SLOTS = 8;
  localparam int unsigned DESC_DEPTH = 128;
  localparam int unsigned MOTION_DEPTH = 4;

  // Reference list entry as far as addressing goes
  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  bottom;
  } ref_loc_t;

  // Partition facts of a macroblock in flight
  typedef struct packed {
    logic conceal;
    slot_t conceal_slot;
    logic conceal_bottom;
    mb_class_e mb_class;
    part_e part;
    logic [3:0][1:0] sub_part;
    logic [3:0][1:0] sub_pred;
    logic direct_8x8;
  } mb_shape_t;

  // Window parameters before clamping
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
    order_e order;
    logic parity;
    slot_t slot;
    scoord_t origin_x;
    scoord_t origin_y;
    coord_t max_x;
    coord_t max_y;
    logic [4:0] lines;
    logic [4:0] columns;
  } win_param_t;

  logic clear;

  assign clear = sync.flush || sync.pic_start;

  // ------------------------------------------------------------------
  // Slot bases of the picture's context, one add per cycle after pic_start
  // ------------------------------------------------------------------
  addr_t [MAX_SLOTS-1:0] slot_base;
  addr_t base_acc;
  logic [SLOT_W:0] base_count;
  logic base_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || sync.pic_start) begin
      base_acc   <= ctxtab.entry[sync.pic.ctx].dpb_base;
      base_count <= '0;
      base_ready <= 1'b0;
    end else if (!base_ready) begin
      slot_base[base_count[SLOT_W-1:0]] <= base_acc;
      base_acc <= base_acc + addr_t'(ctxtab.entry[sync.pic.ctx].slot_bytes);
      base_count <= base_count + 1'b1;
      base_ready <= (base_count == (SLOT_W + 1)'(MAX_SLOTS - 1));
    end
  end

  // ------------------------------------------------------------------
  // Record words: list slots by slice slot, shapes by macroblock address
  // ------------------------------------------------------------------
  ref_loc_t [SLICE_SLOTS-1:0][1:0][MAX_REFS-1:0] ref_loc;
  mb_shape_t [HEADER_SLOTS-1:0] shape_tab;
  logic [SLICE_SLOTS-1:0] direct_8x8_tab;
  slice_rec_t bc_slice;
  logic [5:0] list_word;
  ref_entry_t [1:0] list_pair;
  mb_rec_t bc_mb;
  conceal_rec_t bc_conceal;

  assign list_word = recbc.index - 6'(SLICE_LIST0_WORD);
  assign list_pair = recbc.data;
  assign bc_mb = mb_rec_t'(recbc.data);
  assign bc_conceal = conceal_rec_t'(recbc.data);
  assign bc_slice = slice_rec_t'(recbc.data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_8x8_tab <= '0;
    end else if (recbc.valid && recbc.kind == BC_SLICE && recbc.index == '0) begin
      direct_8x8_tab[recbc.slice_slot] <= bc_slice.direct_8x8_inference
          && (bc_slice.slice_type == SLICE_B);
    end
  end

  always_ff @(posedge clk) begin
    if (recbc.valid && recbc.kind == BC_SLICE && recbc.index >= 6'(SLICE_LIST0_WORD)
        && recbc.index < 6'(SLICE_WEIGHT0_WORD)) begin
      for (int e = 0; e < 2; e++) begin
        ref_loc[recbc.slice_slot][list_word[4]][{
          list_word[3:0], 1'(e)
        }] <=
        '{
            valid: list_pair[e].valid,
            slot: list_pair[e].slot,
            bottom: list_pair[e].parity == FIELD_BOTTOM
        };
      end
    end
    if (recbc.valid && recbc.kind == BC_MB_HEADER) begin
      shape_tab[bc_mb.mb_addr[2:0]] <= '{
          conceal: 1'b0,
          conceal_slot: '0,
          conceal_bottom: 1'b0,
          mb_class: bc_mb.mb_class,
          part: bc_mb.part,
          sub_part: bc_mb.sub_part,
          sub_pred: bc_mb.sub_pred,
          direct_8x8: 1'b0
      };
    end
    if (recbc.valid && recbc.kind == BC_CONCEAL) begin
      shape_tab[bc_conceal.first_mb[2:0]] <= '{
          conceal: 1'b1,
          conceal_slot: bc_conceal.ref_pic.slot,
          conceal_bottom: bc_conceal.ref_pic.parity == FIELD_BOTTOM,
          mb_class: (bc_conceal.mode == CONCEAL_TEMPORAL) ? MB_P_SKIP : MB_I16X16,
          part: PART_16X16,
          sub_part: '0,
          sub_pred: '0,
          direct_8x8: 1'b0
      };
    end
  end

  // ------------------------------------------------------------------
  // Motion of the macroblock being served
  // ------------------------------------------------------------------
  mb_motion_t cur;
  logic busy;
  mb_shape_t shape;
  logic [63:0] win_mask;
  logic [5:0] win_index;
  logic [63:0] remaining;
  logic found;
  logic [5:0] found_index;
  logic [5:0] last_index;
  logic load;

  // Motion of the macroblocks in steps 1 to 4 fits, so ntv_mvp never waits here and the walk
  // of a macroblock whose windows overflow the cache cannot hold back the pulse
  logic queue_valid;
  mb_motion_t queued;
  mb_shape_t queued_shape;

  logic [$clog2(MOTION_DEPTH+1)-1:0] queue_count;
  logic queue_room;
  mb_shape_t arriving_shape;

  // Take direct_8x8_inference_flag of a B slice with the motion
  always_comb begin
    arriving_shape = shape_tab[motion.motion.mb_addr[2:0]];
    arriving_shape.direct_8x8 = direct_8x8_tab[motion.motion.slice_slot];
  end

  ntv_fifo #(
      .WIDTH($bits(mb_shape_t) + $bits(mb_motion_t)),
      .DEPTH(MOTION_DEPTH)
  ) u_motion (
      .clk(clk),
      .rst_n(rst_n && !clear),
      .in_valid(motion.valid),
      .in_ready(queue_room),
      .in_data({arriving_shape, motion.motion}),
      .out_valid(queue_valid),
      .out_ready(load),
      .out_data({queued_shape, queued}),
      .count(queue_count)
  );

  assign motion.ready = rst_n && queue_room;

  assign load = queue_valid && !busy && base_ready && !clear;

  // First block of the partition holding each 4x4 block. With direct_8x8_inference_flag set
  // every 4x4 block of a direct 8x8 quadrant has the motion of the quadrant's corner (8.4.1.2),
  // so the quadrant is served as one 8x8 partition.
  /* verilator lint_off UNUSEDSIGNAL */
  // The conceal fields of the shape do not change the partitions
  function automatic logic partition_start(input mb_shape_t s, input logic [3:0] block);
    logic [1:0] quad;
    logic start;
    quad = block[3:2];
    case (s.mb_class)
      MB_P_SKIP: start = block == '0;
      MB_B_SKIP, MB_B_DIRECT: start = !s.direct_8x8 || (block[1:0] == 2'd0);
      MB_INTER: begin
        case (s.part)
          PART_16X16: start = block == '0;
          PART_16X8:  start = (block == 4'd0) || (block == 4'd8);
          PART_8X16:  start = (block == 4'd0) || (block == 4'd4);
          default: begin
            if (s.sub_pred[quad] == PRED_DIRECT) begin
              start = !s.direct_8x8 || (block[1:0] == 2'd0);
            end else begin
              case (s.sub_part[quad])
                SUB_8X8: start = block[1:0] == 2'd0;
                SUB_8X4: start = !block[0];
                SUB_4X8: start = !block[1];
                default: start = 1'b1;
              endcase
            end
          end
        endcase
      end
      default: start = 1'b1;
    endcase
    return start;
  endfunction

  // Partition size in 4-sample units minus 1
  function automatic logic [3:0] partition_size(input mb_shape_t s, input logic [3:0] block);
    logic [1:0] quad;
    logic [3:0] size;
    quad = block[3:2];
    case (s.mb_class)
      MB_P_SKIP: size = 4'b1111;
      MB_B_SKIP, MB_B_DIRECT: size = s.direct_8x8 ? 4'b0101 : 4'b0000;
      MB_INTER: begin
        case (s.part)
          PART_16X16: size = 4'b1111;
          PART_16X8:  size = 4'b1101;
          PART_8X16:  size = 4'b0111;
          default: begin
            if (s.sub_pred[quad] == PRED_DIRECT) begin
              size = s.direct_8x8 ? 4'b0101 : 4'b0000;
            end else begin
              case (s.sub_part[quad])
                SUB_8X8: size = 4'b0101;
                SUB_8X4: size = 4'b0100;
                SUB_4X8: size = 4'b0001;
                default: size = 4'b0000;
              endcase
            end
          end
        endcase
      end
      default: size = 4'b0000;
    endcase
    return size;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Windows in order: per partition list 0 luma, list 1 luma, list 0 chroma, list 1 chroma
  logic inter_class;
  logic [63:0] mask_next;
  mb_shape_t shape_next;

  assign shape_next  = queued_shape;
  assign inter_class = shape_next.mb_class inside {MB_INTER, MB_P_SKIP, MB_B_SKIP, MB_B_DIRECT};

  always_comb begin
    mask_next = '0;
    for (int k = 0; k < 16; k++) begin
      for (int w = 0; w < 4; w++) begin
        mask_next[4*k+w] = inter_class && partition_start(shape_next, 4'(k)) &&
            queued.blocks[k].pred_flags[w&1] && ((w < 2) || (sync.pic.chroma_format != 2'd0));
      end
    end
  end

  assign remaining = win_mask & ~((64'd1 << win_index) - 64'd1);

  always_comb begin
    found = 1'b0;
    found_index = '0;
    last_index = '0;
    for (int i = 63; i >= 0; i--) begin
      if (remaining[i]) begin
        found = 1'b1;
        found_index = 6'(i);
      end
    end
    for (int i = 0; i < 64; i++) begin
      if (win_mask[i]) begin
        last_index = 6'(i);
      end
    end
  end

  // ------------------------------------------------------------------
  // Walk: next window of the macroblock, then its clamped block ranges
  // ------------------------------------------------------------------
  logic a_valid;
  logic a_advance;
  win_param_t a;
  logic b_valid;
  logic b_advance;
  win_req_t b;
  logic req_ready;
  logic walk_step;

  assign b_advance = !b_valid || req_ready;
  assign a_advance = !a_valid || b_advance;
  assign walk_step = busy && found && a_advance;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy <= 1'b0;
      win_mask <= '0;
      win_index <= '0;
    end else if (load) begin
      busy <= (mask_next != '0);
      win_mask <= mask_next;
      win_index <= '0;
    end else if (busy && !found) begin
      busy <= 1'b0;
    end else if (walk_step) begin
      win_index <= found_index + 1'b1;
      if (found_index == last_index) begin
        busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur   <= queued;
      shape <= shape_next;
    end
  end

  // Stage A: window parameters of the found index
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid <= 1'b0;
    end else if (a_advance) begin
      a_valid <= walk_step;
    end
  end

  // Read fields in a field picture, which has half the frame's lines
  logic field_pic;
  logic bottom_pic;
  order_e order;
  coord_t luma_max_y;
  coord_t chroma_max_y;
  coord_t luma_field_max_y;
  coord_t chroma_field_max_y;

  // Field macroblocks of an MBAFF frame read one field of a frame entry
  logic field_mb;
  logic mb_bottom;
  logic field_read;
  logic [MB_POS_W-1:0] mb_row;

  assign field_mb = !field_pic && sync.pic.mbaff && cur.field && !shape.conceal;
  assign mb_bottom = field_pic ? bottom_pic : cur.mb_y[0];
  assign field_read = field_pic || field_mb;
  assign mb_row = field_mb ? (cur.mb_y >> 1) : cur.mb_y;
  assign luma_field_max_y = COORD_W'(8 * sync.pic.height_mbs - 1);
  assign chroma_field_max_y = COORD_W'(4 * sync.pic.height_mbs - 1);

  assign field_pic = (sync.pic.structure != FIELD_FRAME);
  assign bottom_pic = (sync.pic.structure == FIELD_BOTTOM);
  assign order = field_pic ? ORDER_FIELD : (sync.pic.frame_mbs_only ? ORDER_FRAME : ORDER_SPLIT);
  assign luma_max_y = field_pic ? COORD_W'(8 * sync.pic.height_mbs - 1)
      : COORD_W'(16 * sync.pic.height_mbs - 1);
  assign chroma_max_y = field_pic ? COORD_W'(4 * sync.pic.height_mbs - 1)
      : COORD_W'(8 * sync.pic.height_mbs - 1);

  always_ff @(posedge clk) begin
    if (walk_step) begin
      logic [3:0] raster;
      logic [3:0] size;
      logic ref_bottom;
      logic signed [16:0] chroma_y;
      logic [REF_IDX_W-1:0] ref_idx;
      logic [REF_IDX_W-1:0] entry;
      mv_t mv;
      raster = {found_index[5], found_index[3], found_index[4], found_index[2]};
      size = partition_size(shape, found_index[5:2]);
      mv = cur.blocks[found_index[5:2]].mv[found_index[0]];

      // Name the entry and field, where an even index keeps the macroblock's parity (8.4.2.1)
      ref_idx = cur.blocks[found_index[5:2]].ref_idx[found_index[0]];
      entry = field_mb ? (ref_idx >> 1) : ref_idx;
      if (shape.conceal) begin
        ref_bottom = shape.conceal_bottom;
      end else if (field_mb) begin
        ref_bottom = mb_bottom ^ ref_idx[0];
      end else begin
        ref_bottom = ref_loc[cur.slice_slot][found_index[0]][entry].bottom;
      end

      // A field of the other parity sits a quarter chroma line away (Table 8-10)
      chroma_y = 17'(mv.y);
      if (field_read && ref_bottom != mb_bottom) begin
        chroma_y = mb_bottom ? chroma_y + 17'sd2 : chroma_y - 17'sd2;
      end

      a.chroma <= found_index[1];
      a.list <= found_index[0];
      a.block <= found_index[5:2];
      a.width4 <= size[3:2];
      a.height4 <= size[1:0];
      a.pred_flags <= cur.blocks[found_index[5:2]].pred_flags;
      a.ref_idx <= cur.blocks[found_index[5:2]].ref_idx;
      a.last_of_mb <= (found_index == last_index);
      a.order <= field_mb ? ORDER_FIELD : order;
      a.parity <= ref_bottom;
      if (found_index[1]) begin
        a.mv <= '{x: mv.x, y: chroma_y[15:0]};
        a.lines <= 5'(2 * size[1:0] + 3);
        a.columns <= 5'(2 * size[3:2] + 3);
        a.max_x <= COORD_W'(8 * sync.pic.width_mbs - 1);
        a.max_y <= field_mb ? chroma_field_max_y : chroma_max_y;
        a.origin_x <= $signed(
            {1'b0, COORD_W'(8 * cur.mb_x) + COORD_W'(2 * raster[1:0])}
        ) + scoord_t'(mv.x >>> 3);
        a.origin_y <= $signed(
            {1'b0, COORD_W'(8 * mb_row) + COORD_W'(2 * raster[3:2])}
        ) + scoord_t'(chroma_y >>> 3);
      end else begin
        a.mv <= mv;
        a.lines <= 5'(4 * size[1:0] + 9);
        a.columns <= 5'(4 * size[3:2] + 9);
        a.max_x <= COORD_W'(16 * sync.pic.width_mbs - 1);
        a.max_y <= field_mb ? luma_field_max_y : luma_max_y;
        a.origin_x <= $signed(
            {1'b0, COORD_W'(16 * cur.mb_x) + COORD_W'(4 * raster[1:0])}
        ) + scoord_t'(mv.x >>> 2) - scoord_t'(2);
        a.origin_y <= $signed(
            {1'b0, COORD_W'(16 * mb_row) + COORD_W'(4 * raster[3:2])}
        ) + scoord_t'(mv.y >>> 2) - scoord_t'(2);
      end
      if (shape.conceal) begin
        a.slot <= shape.conceal_slot;
      end else begin
        a.slot <= ref_loc[cur.slice_slot][found_index[0]][entry].slot;
      end
    end
  end

  // Clamp one coordinate into 0 to max
  function automatic coord_t clamp(input scoord_t value, input coord_t max);
    coord_t clamped;
    if (value < 0) begin
      clamped = '0;
    end else if (value > $signed({1'b0, max})) begin
      clamped = max;
    end else begin
      clamped = COORD_W'(value);
    end
    return clamped;
  endfunction

  // Stage B: clamp before any address is formed, then block columns and rows
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      b_valid <= 1'b0;
    end else if (b_advance) begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_advance && a_valid) begin
      coord_t x_first;
      coord_t x_last;
      coord_t y_first;
      coord_t y_last;
      x_first = clamp(a.origin_x, a.max_x);
      x_last  = clamp(a.origin_x + scoord_t'(a.columns) - scoord_t'(1), a.max_x);
      y_first = clamp(a.origin_y, a.max_y);
      y_last  = clamp(a.origin_y + scoord_t'(a.lines) - scoord_t'(1), a.max_y);
      b.chroma <= a.chroma;
      b.list <= a.list;
      b.block <= a.block;
      b.width4 <= a.width4;
      b.height4 <= a.height4;
      b.pred_flags <= a.pred_flags;
      b.ref_idx <= a.ref_idx;
      b.mv <= a.mv;
      b.last_of_mb <= a.last_of_mb;
      b.order <= a.order;
      b.parity <= a.parity;
      b.slot <= a.slot;
      b.base <= slot_base[a.slot];
      b.origin_x <= a.origin_x;
      b.origin_y <= a.origin_y;
      b.col_first <= a.chroma ? (x_first >> 3) : (x_first >> 4);
      b.col_last <= a.chroma ? (x_last >> 3) : (x_last >> 4);
      b.row_first <= y_first >> 2;
      b.row_last <= y_last >> 2;
      for (int p = 0; p < 2; p++) begin
        coord_t first;
        coord_t last;
        first = y_first + COORD_W'(y_first[0] != 1'(p));
        last  = y_last - COORD_W'(y_last[0] != 1'(p));
        b.parity_used[p] <= (first <= last) && (y_last >= COORD_W'(y_first[0] != 1'(p)));
        b.field_first[p] <= first >> 3;
        b.field_last[p]  <= last >> 3;
      end
    end
  end

  // ------------------------------------------------------------------
  // Tags, pins and reads; then banks and beats
  // ------------------------------------------------------------------
  logic tag_desc_valid;
  logic tag_desc_ready;
  desc_t tag_desc;
  logic serve_desc_valid;
  logic serve_desc_ready;
  desc_t serve_desc;
  logic release_valid;
  logic [BANKS-1:0][LINES-1:0] line_ready;
  logic fill_valid;
  logic [BANK_W-1:0] fill_bank;
  logic [LINE_W-1:0] fill_line;
  logic [2*AXI_DATA_W-1:0] fill_data;

  ntv_refc_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .page_cols((sync.pic.width_mbs + 1'b1) >> 1),
      .ctx(sync.pic.ctx),
      .job(sync.pic.job),
      .req_valid(b_valid),
      .req_ready(req_ready),
      .req(b),
      .desc_valid(tag_desc_valid),
      .desc_ready(tag_desc_ready),
      .desc(tag_desc),
      .release_valid(release_valid),
      .line_ready(line_ready),
      .fill_valid(fill_valid),
      .fill_bank(fill_bank),
      .fill_line(fill_line),
      .fill_data(fill_data),
      .rd_valid(ref_rd.req_valid),
      .rd_ready(ref_rd.req_ready),
      .rd_addr(ref_rd.req_addr),
      .rd_ctx(ref_rd.req_ctx),
      .rd_job(ref_rd.req_job),
      .rd_pending(sync.refc_read_pending),
      .rsp_valid(ref_rd.rsp_valid),
      .rsp_last(ref_rd.rsp_last),
      .rsp_data(ref_rd.rsp_data)
  );

  ntv_refc_queue #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n && !clear),
      .in_valid(tag_desc_valid),
      .in_ready(tag_desc_ready),
      .in_data(tag_desc),
      .out_valid(serve_desc_valid),
      .out_ready(serve_desc_ready),
      .out_data(serve_desc)
  );

  ntv_refc_serve u_serve (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .width_mbs(sync.pic.width_mbs),
      .height_mbs(sync.pic.height_mbs),
      .desc_valid(serve_desc_valid),
      .desc_ready(serve_desc_ready),
      .desc(serve_desc),
      .line_ready(line_ready),
      .fill_valid(fill_valid),
      .fill_bank(fill_bank),
      .fill_line(fill_line),
      .fill_data(fill_data),
      .release_valid(release_valid),
      .win(win)
  );

  // Record and picture fields the cache does not use
  logic unused;
  assign unused = ^{queue_count, list_word[5], recbc.last, sync.step_valid, sync.step_ctrl,
                    sync.pic, ref_rd.rsp_err, ctxtab.cpl_base, ctxtab.cpl_bytes, cur,
                    list_pair, bc_mb, bc_conceal, bc_slice};

endmodule
