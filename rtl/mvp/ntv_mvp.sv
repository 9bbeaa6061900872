// Motion vector prediction
module ntv_mvp
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.mvp sync,
    ntv_recbc_if.sink recbc,
    ntv_motion_if.source to_refc,
    ntv_motion_if.source to_dbf,
    ntv_mem_rd_if.client col_rd,
    ntv_mem_wr_if.client motion_wr,
    ntv_ctxtab_if.user ctxtab
);

  localparam int unsigned MVP_STEP = 1;
  localparam int unsigned NB_QUERIES = 8;
  localparam int unsigned OUTSTANDING_W = 6;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_TOP,
    ST_COL,
    ST_LOAD,
    ST_DIRECT,
    ST_WALK,
    ST_LOOKUP,
    ST_WRITE,
    ST_DRAIN
  } state_e;

  // ------------------------------------------------------------------
  // Record words: MVDs and conceal references, slice numbers, list entries
  // ------------------------------------------------------------------
  mv_t [1:0][15:0] mvd_s1;
  ref_entry_t conceal_s1;
  logic [SLICE_SLOTS-1:0][15:0] slot_id;
  slice_param_t [SLICE_SLOTS-1:0] slice_param;
  logic ref_rd;
  logic ref_rd_first;
  logic [REF_TAB_ADDR_W-1:0] ref_rd_addr;
  logic ref_rd_ready;
  ref_fact_t [1:0] ref_rd_fact;

  ntv_mvp_records u_records (
      .clk(clk),
      .rst_n(rst_n),
      .pulse(sync.mvp_pulse),
      .pic_start(sync.pic_start),
      .recbc(recbc),
      .mvd(mvd_s1),
      .conceal_ref(conceal_s1),
      .slot_id(slot_id),
      .slice_param(slice_param),
      .ref_rd(ref_rd),
      .ref_rd_first(ref_rd_first),
      .ref_rd_addr(ref_rd_addr),
      .ref_rd_ready(ref_rd_ready),
      .ref_rd_fact(ref_rd_fact)
  );

  // ------------------------------------------------------------------
  // Macroblock in step 1
  // ------------------------------------------------------------------
  state_e state;
  pic_rec_t pic;
  mb_ctrl_t ctrl;
  mb_rec_t rec;
  logic [15:0] cur_slice_id;
  slice_param_t param;
  logic is_inter_class;
  logic is_intra_class;
  logic walk_needed;
  logic whole_direct;
  logic [3:0] quad_direct;
  logic direct_mb;

  // Copy the step control on the pulse from the step before. It holds what step 1 holds from the
  // next cycle on, so the deep logic starts from a local register and not from the port.
  always_ff @(posedge clk) begin
    if (sync.mvp_pulse) begin
      ctrl <= sync.step_ctrl[MVP_STEP-1];
    end
  end

  assign rec = ctrl.rec;

  // Keep the picture record from pic_start on. No pulse falls in that cycle or the next.
  always_ff @(posedge clk) begin
    if (sync.pic_start) begin
      pic <= sync.pic;
    end
  end
  assign cur_slice_id = slot_id[ctrl.slice_slot];
  assign param = slice_param[ctrl.slice_slot];
  assign whole_direct = (rec.mb_class == MB_B_SKIP) || (rec.mb_class == MB_B_DIRECT);
  assign is_inter_class = (rec.mb_class == MB_INTER) || (rec.mb_class == MB_P_SKIP) || whole_direct;
  assign is_intra_class = (rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16, MB_IPCM});
  assign walk_needed = (rec.mb_class == MB_INTER) || (rec.mb_class == MB_P_SKIP);

  // Direct 8x8 blocks of the macroblock, only in B slices
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad_direct[q] = param.b_slice && (whole_direct || (rec.mb_class == MB_INTER
          && rec.part == PART_8X8 && rec.sub_pred[q] == PRED_DIRECT));
    end
  end

  assign direct_mb = (quad_direct != '0);

  logic [1:0] top_phase;

  // Current macroblock blocks in raster order
  blk_t [15:0] cur;
  logic [15:0] done;

  // Walk over luma4x4BlkIdx and both lists
  logic [3:0] walk_block;
  logic walk_list;
  logic walk_phase;
  logic [1:0] quad;
  logic part_start;
  logic [2:0] part_x4;
  logic [2:0] part_y4;
  logic [2:0] part_w4;
  logic [1:0] part_pred;
  shape_e part_shape;
  logic list_used;
  sref_t part_ref;
  mv_t part_mvd;
  logic [15:0] part_mask;
  logic [15:0] quad_mask;
  logic walk_end;
  logic [4:0] load_count;

  assign quad = walk_block[3:2];

  ntv_mvp_part u_part (
      .rec(rec),
      .walk_block(walk_block),
      .part_start(part_start),
      .part_x4(part_x4),
      .part_y4(part_y4),
      .part_w4(part_w4),
      .part_pred(part_pred),
      .part_shape(part_shape),
      .part_mask(part_mask)
  );

  assign list_used = part_pred[walk_list];
  assign part_ref = (rec.mb_class == MB_P_SKIP) ? '0 : sref_t'({1'b0, rec.ref_idx[walk_list][quad]});
  assign part_mvd = (rec.mb_class == MB_P_SKIP) ? '0 : mvd_s1[walk_list][walk_block];
  assign walk_end = (walk_block == 4'd15) && walk_list;

  nb_t nb_a;
  nb_t nb_b;
  nb_t nb_c;
  nb_t nb_d;
  nb_t pred_a;
  nb_t pred_b;
  nb_t pred_c;
  shape_e pred_shape;
  sref_t pred_ref;
  mv_t pred_mvd;
  logic [15:0] pred_mask;
  mv_t mvp;
  mv_t mv_final;

  // Neighbours of the partition, then of the whole macroblock for spatial direct
  logic field_mb;
  logic nb_fetch;
  logic nb_fetched;
  logic line_wr;
  logic signed [3:0] query_x[NB_QUERIES];
  logic signed [5:0] query_y[NB_QUERIES];
  logic [NB_QUERIES-1:0] query_avail;
  blk_t [NB_QUERIES-1:0] query_blk;
  logic signed [5:0] part_top;

  assign field_mb = pic.mbaff && rec.field && (ctrl.conceal == CONCEAL_NONE);
  assign part_top = $signed({1'b0, part_y4, 2'b00});

  always_comb begin
    query_x[0] = $signed({1'b0, part_x4}) - 4'sd1;
    query_y[0] = part_top;
    query_x[1] = $signed({1'b0, part_x4});
    query_y[1] = part_top - 6'sd1;
    query_x[2] = $signed({1'b0, part_x4 + part_w4});
    query_y[2] = part_top - 6'sd1;
    query_x[3] = $signed({1'b0, part_x4}) - 4'sd1;
    query_y[3] = part_top - 6'sd1;
    query_x[4] = -4'sd1;
    query_y[4] = 6'sd0;
    query_x[5] = 4'sd0;
    query_y[5] = -6'sd1;
    query_x[6] = 4'sd4;
    query_y[6] = -6'sd1;
    query_x[7] = -4'sd1;
    query_y[7] = -6'sd1;
  end

  ntv_mvp_nbr #(
      .QUERIES(NB_QUERIES)
  ) u_nbr (
      .clk(clk),
      .rst_n(rst_n),
      .clear(sync.pic_start || sync.flush),
      .mbaff(pic.mbaff),
      .width_mbs(pic.width_mbs),
      .mb_x(rec.mb_x),
      .mb_y(rec.mb_y),
      .field_mb(field_mb),
      .slice_id(cur_slice_id),
      .cur(cur),
      .done(done),
      .fetch(nb_fetch),
      .fetched(nb_fetched),
      .store(line_wr),
      .query_x(query_x),
      .query_y(query_y),
      .query_avail(query_avail),
      .query_blk(query_blk)
  );

  // Motion of one list of a neighbour
  function automatic nb_t in_list(input logic avail, input blk_t blk, input logic list);
    nb_t result;
    result.avail = avail;
    result.ref_idx = avail ? blk.ref_idx[list] : NO_REF;
    result.mv = (avail && blk.ref_idx[list] >= 0) ? blk.mv[list] : '0;
    return result;
  endfunction

  always_comb begin
    nb_a = in_list(query_avail[0], query_blk[0], walk_list);
    nb_b = in_list(query_avail[1], query_blk[1], walk_list);
    nb_c = in_list(query_avail[2], query_blk[2], walk_list);
    nb_d = in_list(query_avail[3], query_blk[3], walk_list);
  end

  nb_t [1:0] direct_a;
  nb_t [1:0] direct_b;
  nb_t [1:0] direct_c;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      direct_a[l] = in_list(query_avail[4], query_blk[4], 1'(l));
      direct_b[l] = in_list(query_avail[5], query_blk[5], 1'(l));
      direct_c[l] = in_list(query_avail[6], query_blk[6], 1'(l));
      if (!direct_c[l].avail) begin
        direct_c[l] = in_list(query_avail[7], query_blk[7], 1'(l));
      end
    end
  end

  // Register the neighbours, then predict in the next cycle
  always_ff @(posedge clk) begin
    if (state == ST_WALK && !walk_phase) begin
      pred_a <= nb_a;
      pred_b <= nb_b;
      pred_c <= nb_c.avail ? nb_c : nb_d;
      pred_shape <= part_shape;
      pred_ref <= part_ref;
      pred_mvd <= part_mvd;
      pred_mask <= part_mask;
    end
  end

  ntv_mvp_pred u_pred (
      .a(pred_a),
      .b(pred_b),
      .c(pred_c),
      .shape(pred_shape),
      .ref_idx(pred_ref),
      .mvp(mvp)
  );

  assign mv_final.x = mvp.x + pred_mvd.x;
  assign mv_final.y = mvp.y + pred_mvd.y;

  // ------------------------------------------------------------------
  // Motion store and outputs
  // ------------------------------------------------------------------
  logic [2:0] lookup_count;
  logic lookup_req;
  logic lookup_valid;
  logic lookup_list;
  logic [4:0] lookup_entry;
  logic load_req;

  // Read the list table for the direct table load or the motion store lookup. The lookup goes
  // ahead of the list words of a later slice, and the load waits for them.
  assign load_req = (state == ST_LOAD) && !load_count[4];
  assign lookup_req = (state == ST_LOOKUP) && !lookup_count[2];
  assign lookup_valid = lookup_req && ref_rd_ready;
  assign ref_rd_first = lookup_req;

  always_comb begin
    ref_rd = 1'b0;
    ref_rd_addr = '0;
    if (load_req) begin
      ref_rd = 1'b1;
      ref_rd_addr = {ctrl.slice_slot, 1'b0, load_count[3:0]};
    end
    if (lookup_req) begin
      ref_rd = 1'b1;
      ref_rd_addr = {ctrl.slice_slot, lookup_list, lookup_entry[4:1]};
    end
  end

  // ------------------------------------------------------------------
  // Direct prediction
  // ------------------------------------------------------------------
  logic col_take;
  logic col_taken;
  logic col_ready;
  logic col_waiting;
  logic col_read_held;
  logic col_read_pending;
  logic col_loaded;
  logic col_use;
  logic col_frame;
  logic col_field;
  mv_t [15:0] col_mv;
  col_quad_t [3:0] col_quad;
  logic field_pic;
  poc_t poc_current;

  assign field_pic = (pic.structure != FIELD_FRAME);
  assign col_take  = (state == ST_COL) && !col_taken;

  ntv_mvp_col u_col (
      .clk(clk),
      .rst_n(rst_n),
      .clear(sync.pic_start || sync.flush),
      .pic(pic),
      .dpb_base(ctxtab.entry[pic.ctx].dpb_base),
      .slot_bytes(ctxtab.entry[pic.ctx].slot_bytes),
      .recbc(recbc),
      .slice_param(slice_param),
      .col_rd(col_rd),
      .take(col_take),
      .field_mb(field_mb),
      .bottom_mb(rec.mb_y[0]),
      .head_ready(col_ready),
      .head_waiting(col_waiting),
      .read_held(col_read_held),
      .read_pending(col_read_pending),
      .loaded(col_loaded),
      .col_use(col_use),
      .col_frame(col_frame),
      .col_field(col_field),
      .col_mv(col_mv),
      .col_quad(col_quad)
  );

  // List 0 table of the slice, loaded at its first temporal direct macroblock
  logic load_valid;
  logic [3:0] load_word;
  logic table_current;
  logic table_busy;

  assign poc_current = picture_order(pic.structure, pic.poc_top, pic.poc_bottom);

  always_ff @(posedge clk) begin
    load_valid <= load_req && ref_rd_ready;
    load_word  <= load_count[3:0];
  end

  // Derive the direct motion of the whole macroblock once
  logic direct_start;
  logic direct_done;
  blk_t [15:0] direct;

  ntv_mvp_direct u_direct (
      .clk(clk),
      .rst_n(rst_n),
      .start(direct_start),
      .clear(sync.pic_start || sync.flush),
      .slice_slot(ctrl.slice_slot),
      .slice_dropped(recbc.valid && recbc.kind == BC_SLICE),
      .dropped_slot(recbc.slice_slot),
      .load_valid(load_valid),
      .load_word(load_word),
      .load_fact(ref_rd_fact),
      .load_done(state == ST_LOAD && load_count[4] && !load_valid),
      .num_ref_l0(param.num_ref_l0),
      .poc_current(poc_current),
      .poc_col(picture_order(param.col.parity, param.col.poc_top, param.col.poc_bottom)),
      .poc_current_top(pic.poc_top),
      .poc_current_bottom(pic.poc_bottom),
      .poc_col_top(param.col.poc_top),
      .poc_col_bottom(param.col.poc_bottom),
      .field_mb(field_mb),
      .bottom_mb(rec.mb_y[0]),
      .table_current(table_current),
      .table_busy(table_busy),
      .spatial(param.direct_spatial),
      .inference(param.direct_8x8_inference),
      .field(field_pic),
      .col_long_term(param.col.long_term),
      .col_use(col_use),
      .col_frame(col_frame),
      .col_field(col_field),
      .col_mv(col_mv),
      .col_quad(col_quad),
      .nb_a(direct_a),
      .nb_b(direct_b),
      .nb_c(direct_c),
      .done(direct_done),
      .direct(direct)
  );

  // Motion store beats and address
  logic [1:0] beat_index;
  addr_t slot_base;
  addr_t store_addr;
  beat_t store_data;

  ntv_mvp_store u_store (
      .clk(clk),
      .pic(pic),
      .ctx_entry(ctxtab.entry[pic.ctx]),
      .rec(rec),
      .intra(is_intra_class),
      .field_mb(field_mb),
      .inter(is_inter_class),
      .cur(cur),
      .lookup_valid(lookup_valid),
      .lookup_quad(lookup_count[1:0]),
      .lookup_list(lookup_list),
      .lookup_entry(lookup_entry),
      .conceal_temporal(ctrl.conceal == CONCEAL_TEMPORAL),
      .conceal_ref(conceal_s1),
      .ref_rd_fact(ref_rd_fact),
      .beat_index(beat_index),
      .slot_base(slot_base),
      .store_addr(store_addr),
      .store_data(store_data)
  );

  // Write bursts and count their responses
  logic write_take;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic refc_pending;
  logic dbf_pending;
  mb_motion_t motion;

  assign write_take = motion_wr.req_valid && motion_wr.req_ready;
  assign motion_wr.req_valid = rst_n && (state == ST_WRITE);
  assign motion_wr.req_addr = store_addr;
  assign motion_wr.req_ctx = pic.ctx;
  assign motion_wr.req_job = pic.job;
  assign motion_wr.req_data = store_data;
  assign motion_wr.req_strb = '1;
  assign motion_wr.req_last = beat_index[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(write_take && motion_wr.req_last)
          - OUTSTANDING_W'(motion_wr.rsp_valid);
    end
  end

  always_comb begin
    motion = '0;
    motion.mb_addr = rec.mb_addr;
    motion.mb_x = rec.mb_x;
    motion.mb_y = rec.mb_y;
    motion.slice_slot = ctrl.slice_slot;
    motion.intra = is_intra_class;
    motion.field = rec.field;
    for (int k = 0; k < 16; k++) begin
      logic [3:0] raster;
      raster = raster_of_block(4'(k));
      for (int l = 0; l < 2; l++) begin
        motion.blocks[k].pred_flags[l] = (cur[raster].ref_idx[l] >= 0);
        motion.blocks[k].ref_idx[l] = (cur[raster].ref_idx[l] >= 0)
            ? cur[raster].ref_idx[l][REF_IDX_W-1:0] : '0;
        motion.blocks[k].mv[l] = (cur[raster].ref_idx[l] >= 0) ? cur[raster].mv[l] : '0;
      end
    end
  end

  assign to_refc.valid  = rst_n && refc_pending;
  assign to_refc.motion = motion;
  assign to_dbf.valid   = rst_n && dbf_pending;
  assign to_dbf.motion  = motion;

  // ------------------------------------------------------------------
  // Macroblock sequence
  // ------------------------------------------------------------------
  logic ready;
  logic start;
  logic abandon;

  assign start = (state == ST_IDLE) && sync.step_valid[MVP_STEP] && !ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      ready <= 1'b0;
      top_phase <= '0;
      col_taken <= 1'b0;
      load_count <= '0;
      direct_start <= 1'b0;
      walk_block <= '0;
      walk_list <= 1'b0;
      walk_phase <= 1'b0;
      lookup_count <= '0;
      beat_index <= '0;
      abandon <= 1'b0;
      refc_pending <= 1'b0;
      dbf_pending <= 1'b0;
      done <= '0;
    end else if (sync.flush) begin
      // Finish a burst already offered, because a write port cannot withdraw a beat
      col_taken <= 1'b0;
      direct_start <= 1'b0;
      refc_pending <= 1'b0;
      dbf_pending <= 1'b0;
      if (state == ST_WRITE && !(write_take && beat_index[0])) begin
        abandon <= 1'b1;
        ready   <= 1'b0;
        if (write_take) begin
          beat_index <= beat_index + 1'b1;
        end
      end else begin
        abandon <= 1'b0;
        state   <= ST_IDLE;
        ready   <= 1'b1;
      end
    end else begin
      direct_start <= 1'b0;
      if (sync.mvp_pulse) begin
        ready <= !sync.step_valid[MVP_STEP-1];
      end
      if (to_refc.ready) begin
        refc_pending <= 1'b0;
      end
      if (to_dbf.ready) begin
        dbf_pending <= 1'b0;
      end
      case (state)
        ST_IDLE: begin
          if (!sync.step_valid[MVP_STEP] && !sync.mvp_pulse) begin
            ready <= 1'b1;
          end
          if (start) begin
            state <= ST_TOP;
            top_phase <= '0;
            done <= '0;
          end
        end
        ST_TOP: begin
          top_phase <= 2'd1;
          if (nb_fetched) begin
            state <= ST_COL;
            col_taken <= 1'b0;
            walk_block <= '0;
            walk_list <= 1'b0;
            walk_phase <= 1'b0;
            lookup_count <= '0;
          end
        end
        ST_COL: begin
          if (col_take && col_ready) begin
            col_taken <= 1'b1;
          end
          if (col_loaded) begin
            load_count <= '0;
            if (direct_mb && !param.direct_spatial && !table_current) begin
              state <= ST_LOAD;
            end else if (direct_mb) begin
              state <= ST_DIRECT;
              direct_start <= 1'b1;
            end else begin
              state <= walk_needed ? ST_WALK : ST_LOOKUP;
            end
          end
        end
        ST_LOAD: begin
          if (load_req) begin
            load_count <= load_count + 5'(ref_rd_ready);
          end else if (!load_valid && !table_busy) begin
            state <= ST_DIRECT;
            direct_start <= 1'b1;
          end
        end
        ST_DIRECT: begin
          if (direct_done) begin
            state <= whole_direct ? ST_LOOKUP : ST_WALK;
          end
        end
        ST_WALK: begin
          if (walk_phase == 1'b0 && walk_block[1:0] == 2'd0 && !walk_list && quad_direct[quad]) begin
            done <= done | quad_mask;
          end
          if (!walk_phase && part_start && list_used) begin
            walk_phase <= 1'b1;
          end else begin
            walk_phase <= 1'b0;
            walk_list  <= !walk_list;
            if (walk_list) begin
              walk_block <= walk_block + 1'b1;
            end
            if (walk_phase) begin
              done <= done | pred_mask;
            end
            if (walk_end) begin
              state <= ST_LOOKUP;
            end
          end
        end
        ST_LOOKUP: begin
          if (!lookup_req || ref_rd_ready) begin
            lookup_count <= lookup_count + 1'b1;
          end
          if (lookup_count == 3'd4) begin
            state <= ST_WRITE;
            beat_index <= '0;
            refc_pending <= 1'b1;
            dbf_pending <= 1'b1;
          end
        end
        ST_WRITE: begin
          if (write_take) begin
            beat_index <= beat_index + 1'b1;
            if (abandon && beat_index[0]) begin
              abandon <= 1'b0;
              state   <= ST_IDLE;
              ready   <= 1'b1;
            end else if (beat_index == 2'd3) begin
              state <= ST_DRAIN;
            end
          end
        end
        default: begin
          if (!refc_pending && !dbf_pending
              && (!ctrl.last_in_pic || (outstanding == '0 && !write_take))) begin
            state <= ST_IDLE;
            ready <= 1'b1;
          end
        end
      endcase
    end
  end

  // Build the macroblock's blocks; direct 8x8 blocks are copied when the walk reaches them
  always_comb begin
    quad_mask = '0;
    for (int i = 0; i < 4; i++) begin
      quad_mask[{quad[1], i[1], quad[0], i[0]}] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < 16; i++) begin
        cur[i].ref_idx <= {NO_REF, NO_REF};
        cur[i].mv <= '0;
      end
    end else if (state == ST_DIRECT && direct_done && whole_direct) begin
      cur <= direct;
    end else if (state == ST_WALK && !walk_phase && walk_block[1:0] == 2'd0 && !walk_list
                 && quad_direct[quad]) begin
      for (int i = 0; i < 16; i++) begin
        if (quad_mask[i]) begin
          cur[i] <= direct[i];
        end
      end
    end else if (state == ST_WALK && walk_phase) begin
      for (int i = 0; i < 16; i++) begin
        if (pred_mask[i]) begin
          cur[i].ref_idx[walk_list] <= pred_ref;
          cur[i].mv[walk_list] <= mv_final;
        end
      end
    end
  end

  // Keep the bottom row and right column for later macroblocks
  assign line_wr = lookup_valid && (lookup_count == '0);
  assign nb_fetch = (state == ST_TOP) && (top_phase == 2'd0);

  // Stay not ready while a read of a cleared picture waits, because ntv_mem counts it against its
  // context only once taken and a fence must see it
  assign sync.mvp_ready = rst_n && ready && !col_read_held;
  assign sync.mvp_read_pending = rst_n && col_read_pending;

  // Fields that other stages use
  logic unused;
  assign unused = ^{conceal_s1, rec, motion_wr.rsp_err, lookup_entry[0], recbc.last, ctxtab.cpl_base,
                    ctxtab.cpl_bytes, col_waiting, param};

endmodule
