// Macroblock layer
module ntv_mbsyn_mbctl
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice start and cancel; the records carry fields for other units
    input logic start,
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_rec_t slice,
    input pic_rec_t pic,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][MAX_REFS-1:0][1:0] ref_flags,  // substitute, errored per list entry
    input logic cancel,
    output logic busy,

    // Slice outcome
    output logic finish,
    output logic finish_bad,
    output logic [16:0] finish_count,

    // Bit window
    input logic [WIN_BITS-1:0] window,
    input logic [WIN_COUNT_W-1:0] avail,
    input logic ended,
    input logic [2:0] byte_phase,
    output logic rd_start,
    output logic rd_flush,
    output logic [USE_W-1:0] consume,

    // Record staging
    input logic [STAGE_BANKS-1:0] bank_busy,
    output logic stage_we,
    output logic [STAGE_ADDR_W-1:0] stage_addr,
    output beat_t stage_data,
    output logic commit,
    output logic commit_bank,
    output logic [STAGE_WORD_W-1:0] commit_words,

    // CABAC engine requests
    ntv_cabac_if.mbsyn cabac
);

  m_state_e state;

  // Slice parameters
  slice_type_e slice_type;
  logic [5:0] num_ref_l0;
  logic [5:0] num_ref_l1;
  logic transform_8x8_mode;
  logic constrained_intra;
  logic direct_8x8_inference;
  logic mono;
  logic field_pic;
  logic [MB_COLS_W-1:0] width_mbs;
  logic [MB_ADDR_W:0] pic_size;
  mb_addr_t first_mb;
  logic end_mb_valid;
  mb_addr_t end_mb;
  logic overrun;
  logic bad_slice;
  logic cabac_mode;
  logic [1:0] cabac_init_idc;
  qp_t slice_qp;
  logic pcm_reinit;
  logic dqp_prev;
  logic dqp_own;

  // Position
  mb_addr_t mb_addr;
  logic [MB_POS_W-1:0] mb_x;
  logic [MB_POS_W-1:0] mb_y;
  logic [MB_ADDR_W:0] locate_rest;
  qp_t qp;
  logic [16:0] skip_count;
  logic [16:0] mb_count;
  logic bank;
  logic [15:0] watchdog;

  // Macroblock fields
  mb_class_e mb_class;
  part_e part;
  logic [1:0][1:0] part_pred;
  logic [3:0][1:0] sub_part;
  logic [3:0][1:0] sub_pred;
  logic [1:0][3:0][REF_IDX_W-1:0] ref_idx;
  mv_t [1:0][15:0] mvd;
  logic [15:0][3:0] modes;  // raster order
  logic [1:0] chroma_mode;
  logic [1:0] intra16_mode;
  logic [5:0] cbp;
  logic transform_8x8;
  logic ref0_only;
  logic direct16;
  logic [15:0][4:0] total_luma;  // raster order
  logic [3:0][4:0] total_cb;
  logic [3:0][4:0] total_cr;
  logic [15:0] nonzero;  // luma4x4BlkIdx order
  logic [4:0] step;  // intra block, partition or MVD word index
  logic [1:0] sub_index;
  logic list_index;
  logic component;
  beat_t pcm_word;
  logic [6:0] pcm_count;
  logic pcm_zero;

  logic bits_ok;
  logic [16:0] eg_code;
  logic signed [15:0] mvd_value;

  assign pcm_zero = mono && (pcm_count >= 7'd64);

  // Signals between the macroblock layer and its helpers
  resid_req_t resid_req;
  logic [USE_W-1:0] resid_consume;
  logic rs_start;
  logic rs_done;
  logic rs_error;
  logic coef_clear;
  logic coef_flush;
  logic coef_idle;
  logic [8:0] coef_count;
  logic [STAGE_WORD_W-1:0] coef_word_end;
  logic [5:0] handoff_block;
  scan_e handoff_scan;
  logic coef_word_we;
  logic [STAGE_WORD_W-1:0] coef_word_index;
  beat_t coef_word_data;
  logic [4:0] seq_step;
  logic nbr_rd;
  logic nbr_we;
  logic [3:0] mode_raster;
  logic [3:0] mode_final;
  logic seq_present;
  logic [3:0] seq_block;
  logic seq_chroma;
  logic seq_cr;
  logic [1:0] seq_chroma_index;
  logic type_intra;
  logic [4:0] intra_code;
  logic [4:0] inter_code;
  logic type_bad;
  logic [4:0] i16_code;
  logic [1:0] i16_chroma;
  logic [1:0][1:0] b_part_pred;
  logic [3:0] b_sub_type;
  logic [2:0] part_count;
  logic walk_uses;
  logic [2:0] walk_subs;
  logic [3:0] walk_block;
  logic [3:0] walk_mask;
  logic [5:0] walk_refs;
  logic walk_ref_present;
  logic sub_whole;
  mb_rec_t header;
  logic [STAGE_WORD_W-1:0] record_words;
  logic [USE_W-1:0] own_consume;
  logic fail;
  logic value_bad;
  qp_t qp_next;
  logic step_fire;
  logic bank_ready;

  // CABAC element sequencer
  logic el_req;
  el_kind_e el_kind;
  logic el_done;
  logic [16:0] el_code;
  logic [3:0] el_bits;
  logic el_error;
  logic el_state;
  logic [16:0] code;
  logic [3:0] mode_bits;
  logic flag_bit;
  cabac_nbr_t cabac_nbr;
  logic [3:0] block_cat;
  logic [1:0] cbf_inc;
  logic block_req;
  logic block_done;
  logic cabac_coef_we;
  logic [5:0] cabac_coef_scan;
  logic signed [15:0] cabac_coef_level;
  logic [2:0] dc_cbf;
  logic [5:0] cbp_new;
  logic [1:0][15:0][1:0][MVD_SUM_W-1:0] mvd_abs;  // raster order
  logic [1:0] ref_inc;
  logic [1:0] mvd_inc;

  // Residual blocks

  ntv_mbsyn_rsdctl u_rsdctl (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel || (state == M_IDLE)),
      .window(window),
      .avail(avail),
      .ended(ended),
      .consume(resid_consume),
      .clear(coef_clear),
      .pcm_fill((state == M_MB_TYPE) && step_fire && !value_bad && type_intra && (intra_code == 5'd25)),
      .start(rs_start),
      .done(rs_done),
      .error(rs_error),
      .flush(coef_flush),
      .idle(coef_idle),
      .inter(mb_class == MB_INTER),
      .intra16(mb_class == MB_I16X16),
      .mono(mono),
      .cbp(cbp),
      .transform_8x8(transform_8x8),
      .field_pic(field_pic),
      .cabac(cabac_mode),
      .block_req(block_req),
      .block_done(block_done),
      .block_total(el_code[6:0]),
      .cabac_coef_we(cabac_coef_we),
      .cabac_coef_scan(cabac_coef_scan),
      .cabac_coef_level(cabac_coef_level),
      .dc_cbf(dc_cbf),
      .seq_step(seq_step),
      .seq_present(seq_present),
      .seq_block(seq_block),
      .seq_chroma(seq_chroma),
      .seq_cr(seq_cr),
      .seq_chroma_index(seq_chroma_index),
      .resid_req(resid_req),
      .handoff_block(handoff_block),
      .handoff_scan(handoff_scan),
      .total_luma(total_luma),
      .total_cb(total_cb),
      .total_cr(total_cr),
      .nonzero(nonzero),
      .coef_count(coef_count),
      .coef_word_end(coef_word_end),
      .word_we(coef_word_we),
      .word_index(coef_word_index),
      .word_data(coef_word_data)
  );

  // Neighbor context, intra mode prediction and residual block requests

  ntv_mbsyn_nbr u_nbr (
      .clk(clk),
      .rst_n(rst_n),
      .slice_start(start && (state == M_IDLE)),
      .first_mb(first_mb),
      .width_mbs(width_mbs),
      .constrained_intra(constrained_intra),
      .mono(mono),
      .mb_addr(mb_addr),
      .mb_x(mb_x),
      .mb_y(mb_y),
      .nbr_rd(nbr_rd),
      .latch_top(state == M_MB_TOP),
      .nbr_we(nbr_we),
      .mb_class(mb_class),
      .transform_8x8(transform_8x8),
      .cbp(cbp),
      .modes(modes),
      .total_luma(total_luma),
      .total_cb(total_cb),
      .total_cr(total_cr),
      .mode_step(step[3:0]),
      .seq_step(seq_step),
      .chroma_mode(chroma_mode),
      .dc_cbf(dc_cbf),
      .ref_idx(ref_idx),
      .mvd_abs(mvd_abs),
      .cabac_nbr(cabac_nbr),
      .block_cat(block_cat),
      .cbf_inc(cbf_inc),
      .mode_bits(mode_bits),
      .mode_raster(mode_raster),
      .mode_final(mode_final),
      .seq_present(seq_present),
      .seq_block(seq_block),
      .seq_chroma(seq_chroma),
      .seq_cr(seq_cr),
      .seq_chroma_index(seq_chroma_index),
      .resid_req(resid_req),
      .handoff_block(handoff_block),
      .handoff_scan(handoff_scan)
  );

  // Type tables, partition walk and record header

  ntv_mbsyn_mbinfo u_mbinfo (
      .slice_type(slice_type),
      .num_ref_l0(num_ref_l0),
      .num_ref_l1(num_ref_l1),
      .direct_8x8_inference(direct_8x8_inference),
      .field_pic(field_pic),
      .ref_flags(ref_flags),
      .eg_code(code),
      .type_intra(type_intra),
      .intra_code(intra_code),
      .inter_code(inter_code),
      .type_bad(type_bad),
      .i16_code(i16_code),
      .i16_chroma(i16_chroma),
      .b_part_pred(b_part_pred),
      .b_sub_type(b_sub_type),
      .step(step[1:0]),
      .sub_index(sub_index),
      .list_index(list_index),
      .ref0_only(ref0_only),
      .part_count(part_count),
      .walk_uses(walk_uses),
      .walk_subs(walk_subs),
      .walk_block(walk_block),
      .walk_mask(walk_mask),
      .walk_refs(walk_refs),
      .walk_ref_present(walk_ref_present),
      .sub_whole(sub_whole),
      .mb_addr(mb_addr),
      .mb_x(mb_x),
      .mb_y(mb_y),
      .qp(qp),
      .mb_class(mb_class),
      .part(part),
      .part_pred(part_pred),
      .sub_part(sub_part),
      .sub_pred(sub_pred),
      .ref_idx(ref_idx),
      .modes(modes),
      .chroma_mode(chroma_mode),
      .intra16_mode(intra16_mode),
      .cbp(cbp),
      .transform_8x8(transform_8x8),
      .nonzero(nonzero),
      .coef_count(coef_count),
      .coef_word_end(coef_word_end),
      .header(header),
      .record_words(record_words)
  );

  // Syntax element at the window head: bits taken, errors and range checks

  assign consume = own_consume + resid_consume;

  ntv_mbsyn_field u_field (
      .state(state),
      .window(window),
      .avail(avail),
      .ended(ended),
      .byte_phase(byte_phase),
      .bits_ok(bits_ok),
      .cabac(cabac_mode && el_state),
      .cabac_code(el_code),
      .cabac_error(el_error),
      .eg_code(eg_code),
      .mvd_value(mvd_value),
      .slice_type(slice_type),
      .mono(mono),
      .pic_size(pic_size),
      .mb_addr(mb_addr),
      .qp(qp),
      .type_bad(type_bad),
      .step(step),
      .component(component),
      .part_count(part_count),
      .walk_uses(walk_uses),
      .walk_refs(walk_refs),
      .walk_ref_present(walk_ref_present),
      .pcm_zero(pcm_zero),
      .resid_error(rs_error),
      .watchdog_expired(watchdog == 16'hFFFF),
      .own_consume(own_consume),
      .fail(fail),
      .value_bad(value_bad),
      .qp_next(qp_next)
  );

  // Elements of a CABAC slice come from the engine, the rest from the window
  assign el_state = (state == M_CABAC_INIT) || (state == M_MB_TYPE) || (state == M_T8_INTRA) ||
      (state == M_PRED_MODE) || (state == M_CHROMA_MODE) || (state == M_CBP) || (state == M_QP) ||
      (state == M_NEXT) || (state == M_RESID) || (state == M_SKIP_RUN) || (state == M_SUB_TYPE) ||
      (state == M_REF) || (state == M_MVD) || (state == M_T8_INTER);
  assign step_fire = (cabac_mode && el_state) ? (el_done && !fail) : (bits_ok && !fail);
  assign code = (cabac_mode && el_state) ? el_code : eg_code;
  assign mode_bits = cabac_mode ? el_bits : window[WIN_BITS-1-:4];
  assign flag_bit = cabac_mode ? el_code[0] : window[WIN_BITS-1];

  always_comb begin
    el_req  = 1'b0;
    el_kind = EL_END;
    case (state)
      M_CABAC_INIT: begin
        el_req  = 1'b1;
        el_kind = pcm_reinit ? EL_REINIT : EL_INIT;
      end
      M_MB_TYPE: begin
        el_req = 1'b1;
        case (slice_type)
          SLICE_I: el_kind = EL_MB_TYPE_I;
          SLICE_P: el_kind = EL_MB_TYPE_P;
          default: el_kind = EL_MB_TYPE_B;
        endcase
      end
      M_SKIP_RUN: begin
        el_req  = 1'b1;
        el_kind = EL_SKIP;
      end
      M_SUB_TYPE: begin
        el_req  = 1'b1;
        el_kind = (slice_type == SLICE_B) ? EL_SUB_B : EL_SUB_P;
      end
      M_REF: begin
        el_req  = (step < 5'(part_count)) && walk_ref_present;
        el_kind = EL_REF;
      end
      M_MVD: begin
        el_req  = (step < 5'(part_count)) && walk_uses;
        el_kind = EL_MVD;
      end
      M_T8_INTER, M_T8_INTRA: begin
        el_req  = 1'b1;
        el_kind = EL_T8;
      end
      M_PRED_MODE: begin
        el_req  = 1'b1;
        el_kind = EL_PRED_MODE;
      end
      M_CHROMA_MODE: begin
        el_req  = 1'b1;
        el_kind = EL_CHROMA_MODE;
      end
      M_CBP: begin
        el_req  = 1'b1;
        el_kind = EL_CBP;
      end
      M_QP: begin
        el_req  = 1'b1;
        el_kind = EL_QP;
      end
      M_NEXT: begin
        el_req  = 1'b1;
        el_kind = EL_END;
      end
      default: begin
      end
    endcase
    el_req = el_req && cabac_mode;
    if (block_req) begin
      el_req  = 1'b1;
      el_kind = EL_BLOCK;
    end
  end

  assign block_done = el_done && (state == M_RESID);

  ntv_mbsyn_cabac u_cabac (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel || (state == M_IDLE) || (state == M_ERROR)),
      .slice_type(slice_type),
      .init_idc(cabac_init_idc),
      .slice_qp(slice_qp),
      .mono(mono),
      .field_pic(field_pic),
      .mb_start(cabac_mode && (state == M_MB_TOP)),
      .el_req(el_req),
      .el_kind(el_kind),
      .nbr(cabac_nbr),
      .dqp_prev(dqp_prev),
      .block_cat(block_cat),
      .cbf_inc(cbf_inc),
      .ref_inc(ref_inc),
      .mvd_inc(mvd_inc),
      .mvd_vertical(component),
      .el_done(el_done),
      .el_code(el_code),
      .el_bits(el_bits),
      .el_error(el_error),
      .coef_we(cabac_coef_we),
      .coef_scan(cabac_coef_scan),
      .coef_level(cabac_coef_level),
      .cabac(cabac)
  );

  // ref_idx and mvd context increments
  ntv_mbsyn_mvdctx u_mvdctx (
      .clk(clk),
      .rst_n(rst_n),
      .clear(state == M_MB_TOP),
      .update((state == M_MVD) && step_fire && walk_uses && (step < 5'(part_count))),
      .list_index(list_index),
      .component(component),
      .walk_block(walk_block),
      .part(part),
      .sub_part(sub_part[step[1:0]]),
      .mvd_value(mvd_value),
      .ref_idx(ref_idx),
      .cabac_nbr(cabac_nbr),
      .ref_inc(ref_inc),
      .mvd_inc(mvd_inc),
      .mvd_abs(mvd_abs)
  );

  // coded_block_pattern as decoded; CAVLC maps its codeNum
  assign cbp_new = cabac_mode ? el_code[5:0] : cbp_map(
      eg_code[5:0], (mb_class == MB_I4X4) || (mb_class == MB_I8X8), mono
  );

  // Block a macroblock start until its staging bank is free
  assign bank_ready = !bank_busy[bank];

  // A slice that goes on past the first macroblock of the next slice is bad
  assign overrun = end_mb_valid && (mb_addr >= end_mb);

  always_comb begin
    rd_start = start && (state == M_IDLE);
    rd_flush = 1'b0;
    coef_clear = 1'b0;
    rs_start = 1'b0;
    coef_flush = 1'b0;
    nbr_rd = 1'b0;
    nbr_we = 1'b0;
    stage_we = 1'b0;
    stage_addr = {bank, STAGE_WORD_W'(0)};
    stage_data = header;
    commit = 1'b0;
    commit_bank = bank;
    commit_words = record_words;
    finish = 1'b0;
    case (state)
      M_SKIP_MB: begin
        if (bank_ready && !overrun) begin
          stage_we = 1'b1;
          commit   = 1'b1;
          nbr_we   = 1'b1;
        end
      end
      M_SKIP_RUN: begin
        coef_clear = 1'b1;
      end
      M_MB_START: begin
        nbr_rd = bank_ready;
        coef_clear = bank_ready;
      end
      M_QP: begin
        rs_start = step_fire && !value_bad;
      end
      M_PCM: begin
        stage_we = (pcm_count[2:0] == 3'd7) && ((own_consume != '0) || pcm_zero);
        stage_addr = {bank, STAGE_WORD_W'(pcm_count[6:3]) + STAGE_WORD_W'(1)};
        stage_data = pcm_word;
        stage_data[224+:32] = {
          window[WIN_BITS-25-:8],
          window[WIN_BITS-17-:8],
          window[WIN_BITS-9-:8],
          window[WIN_BITS-1-:8]
        };
        if (pcm_zero) begin
          stage_data = '0;
        end
      end
      M_COMMIT_WAIT: begin
        coef_flush = coef_idle;
      end
      M_COMMIT_MVD: begin
        stage_we   = 1'b1;
        stage_addr = {bank, STAGE_WORD_W'(step[1:0]) + STAGE_WORD_W'(1)};
        stage_data = step[0] ? mvd[step[1]][15:8] : mvd[step[1]][7:0];
      end
      M_COMMIT_HDR: begin
        stage_we = 1'b1;
        commit   = 1'b1;
        nbr_we   = 1'b1;
      end
      M_ERROR, M_DRAIN: begin
        rd_flush = (avail != '0) || ended;
        finish   = rd_flush;
      end
      M_NEXT: begin
        if (!cabac_mode && bits_ok && ended && (avail == '0)) begin
          rd_flush = 1'b1;
          finish   = 1'b1;
        end
      end
      default: begin
      end
    endcase
    if (coef_word_we) begin
      stage_we   = 1'b1;
      stage_addr = {bank, coef_word_index};
      stage_data = coef_word_data;
    end
  end

  assign busy = (state != M_IDLE);
  assign finish_bad = (state == M_ERROR) || bad_slice;
  assign finish_count = mb_count;

  // Macroblock layer state machine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= M_IDLE;
      slice_type <= SLICE_I;
      num_ref_l0 <= '0;
      num_ref_l1 <= '0;
      transform_8x8_mode <= 1'b0;
      constrained_intra <= 1'b0;
      direct_8x8_inference <= 1'b0;
      mono <= 1'b0;
      field_pic <= 1'b0;
      width_mbs <= '0;
      pic_size <= '0;
      first_mb <= '0;
      end_mb_valid <= 1'b0;
      end_mb <= '0;
      bad_slice <= 1'b0;
      cabac_mode <= 1'b0;
      cabac_init_idc <= '0;
      slice_qp <= '0;
      pcm_reinit <= 1'b0;
      dqp_prev <= 1'b0;
      dqp_own <= 1'b0;
      mb_addr <= '0;
      mb_x <= '0;
      mb_y <= '0;
      locate_rest <= '0;
      qp <= '0;
      skip_count <= '0;
      mb_count <= '0;
      bank <= 1'b0;
      watchdog <= '0;
      mb_class <= MB_I4X4;
      part <= PART_16X16;
      part_pred <= '0;
      sub_part <= '0;
      sub_pred <= '0;
      ref_idx <= '0;
      mvd <= '0;
      modes <= '0;
      chroma_mode <= '0;
      intra16_mode <= '0;
      cbp <= '0;
      transform_8x8 <= 1'b0;
      ref0_only <= 1'b0;
      direct16 <= 1'b0;
      step <= '0;
      sub_index <= '0;
      list_index <= 1'b0;
      component <= 1'b0;
      pcm_word <= '0;
      pcm_count <= '0;
    end else if (cancel) begin
      state <= M_IDLE;
    end else begin
      if ((state == M_MB_START) || (state == M_SKIP_MB) || (state == M_IDLE)) begin
        watchdog <= '0;
      end else if (bits_ok) begin
        watchdog <= watchdog + 16'd1;
      end

      if (fail && (state != M_ERROR)) begin
        state <= M_ERROR;
      end else begin
        case (state)
          M_IDLE: begin
            if (start) begin
              slice_type <= slice.slice_type;
              num_ref_l0 <= slice.num_ref_l0;
              num_ref_l1 <= slice.num_ref_l1;
              transform_8x8_mode <= slice.transform_8x8_mode;
              constrained_intra <= slice.constrained_intra;
              direct_8x8_inference <= slice.direct_8x8_inference;
              mono <= (pic.chroma_format == 2'd0);
              field_pic <= (pic.structure != FIELD_FRAME);
              width_mbs <= pic.width_mbs;
              pic_size <= (MB_ADDR_W + 1)'((MB_ADDR_W + 1)'(pic.width_mbs) *
                  ((pic.structure != FIELD_FRAME) ? ((MB_ADDR_W + 1)'(pic.height_mbs) >> 1) :
                  (MB_ADDR_W + 1)'(pic.height_mbs)));
              first_mb <= slice.first_mb;
              end_mb_valid <= slice.end_mb_valid;
              end_mb <= slice.end_mb;
              mb_addr <= slice.first_mb;
              locate_rest <= {1'b0, slice.first_mb};
              mb_x <= '0;
              mb_y <= '0;
              qp <= slice.slice_qp;
              mb_count <= '0;
              cabac_mode <= slice.cabac;
              cabac_init_idc <= slice.cabac_init_idc;
              slice_qp <= slice.slice_qp;
              pcm_reinit <= 1'b0;
              dqp_prev <= 1'b0;
              bad_slice <= slice.mbaff || (pic.width_mbs == '0);
              state <= (slice.mbaff || (pic.width_mbs == '0)) ? M_ERROR : M_LOCATE;
            end
          end

          // Find the first macroblock's row by repeated subtraction
          M_LOCATE: begin
            if ({1'b0, first_mb} >= pic_size) begin
              state <= M_ERROR;
            end else if (locate_rest >= (MB_ADDR_W + 1)'(width_mbs)) begin
              locate_rest <= locate_rest - (MB_ADDR_W + 1)'(width_mbs);
              mb_y <= mb_y + 1'b1;
            end else begin
              mb_x <= MB_POS_W'(locate_rest);
              if (cabac_mode) begin
                state <= M_CABAC_ALIGN;
              end else begin
                state <= (slice_type == SLICE_I) ? M_MB_START : M_SKIP_RUN;
              end
            end
          end

          // cabac_alignment_one_bit, then the engine loads its contexts
          M_CABAC_ALIGN: begin
            if (step_fire) begin
              state <= M_CABAC_INIT;
            end
          end

          M_CABAC_INIT: begin
            if (step_fire) begin
              pcm_reinit <= 1'b0;
              state <= pcm_reinit ? M_COMMIT_HDR : M_MB_START;
            end
          end

          M_SKIP_RUN: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
                skip_count <= eg_code;
                if (eg_code == '0) begin
                  state <= cabac_mode ? M_MB_TYPE : M_MB_START;
                end else begin
                  state <= M_SKIP_MB;
                end
              end
            end
          end

          // Write one skipped macroblock per free bank
          M_SKIP_MB: begin
            if (overrun) begin
              state <= M_ERROR;
            end else if (bank_ready) begin
              dqp_prev <= 1'b0;
              bank <= !bank;
              mb_count <= mb_count + 17'd1;
              skip_count <= skip_count - 17'd1;
              mb_addr <= mb_addr + 1'b1;
              if (mb_x == MB_POS_W'(width_mbs - 1'b1)) begin
                mb_x <= '0;
                mb_y <= mb_y + 1'b1;
              end else begin
                mb_x <= mb_x + 1'b1;
              end
              if (skip_count == 17'd1) begin
                state <= M_NEXT;
              end
            end
          end

          M_MB_START: begin
            if (({1'b0, mb_addr} >= pic_size) || overrun) begin
              state <= M_ERROR;
            end else if (bank_ready) begin
              state <= M_MB_TOP;
            end
          end

          M_MB_TOP: begin
            part <= PART_16X16;
            part_pred <= '0;
            sub_part <= '0;
            sub_pred <= '0;
            ref_idx <= '0;
            mvd <= '0;
            modes <= {16{4'd2}};
            chroma_mode <= '0;
            intra16_mode <= '0;
            cbp <= '0;
            transform_8x8 <= 1'b0;
            ref0_only <= 1'b0;
            direct16 <= 1'b0;
            dqp_own <= 1'b0;
            step <= '0;
            sub_index <= '0;
            list_index <= 1'b0;
            component <= 1'b0;
            state <= (cabac_mode && (slice_type != SLICE_I)) ? M_SKIP_RUN : M_MB_TYPE;
          end

          M_MB_TYPE: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else if (type_intra) begin
                if (intra_code == 5'd0) begin
                  mb_class <= MB_I4X4;
                  state <= transform_8x8_mode ? M_T8_INTRA : M_PRED_MODE;
                end else if (intra_code == 5'd25) begin
                  mb_class <= MB_IPCM;
                  state <= M_PCM_ALIGN;
                end else begin
                  mb_class <= MB_I16X16;
                  intra16_mode <= i16_code[1:0];
                  cbp <= {i16_chroma, (i16_code >= 5'd12) ? 4'hF : 4'h0};
                  state <= mono ? M_QP : M_CHROMA_MODE;
                end
              end else if (slice_type == SLICE_P) begin
                mb_class <= MB_INTER;
                case (inter_code)
                  5'd0: begin
                    part <= PART_16X16;
                    part_pred <= {2'b00, PRED_L0};
                    state <= M_REF;
                  end
                  5'd1, 5'd2: begin
                    part <= (inter_code == 5'd1) ? PART_16X8 : PART_8X16;
                    part_pred <= {PRED_L0, PRED_L0};
                    state <= M_REF;
                  end
                  default: begin
                    part <= PART_8X8;
                    ref0_only <= (inter_code == 5'd4);
                    state <= M_SUB_TYPE;
                  end
                endcase
              end else begin
                if (inter_code == 5'd0) begin
                  mb_class <= MB_B_DIRECT;
                  direct16 <= 1'b1;
                  state <= M_CBP;
                end else if (inter_code <= 5'd3) begin
                  mb_class <= MB_INTER;
                  part <= PART_16X16;
                  part_pred <= {2'b00, inter_code[1:0]};
                  state <= M_REF;
                end else if (inter_code == 5'd22) begin
                  mb_class <= MB_INTER;
                  part <= PART_8X8;
                  state <= M_SUB_TYPE;
                end else begin
                  mb_class <= MB_INTER;
                  part <= inter_code[0] ? PART_8X16 : PART_16X8;
                  part_pred <= b_part_pred;
                  state <= M_REF;
                end
              end
            end
          end

          M_PCM_ALIGN: begin
            if (step_fire) begin
              pcm_count <= '0;
              pcm_word <= '0;
              state <= M_PCM;
            end
          end

          // Read 384 samples, four per cycle
          M_PCM: begin
            if ((own_consume != '0) || pcm_zero) begin
              pcm_word  <= (pcm_count[2:0] == 3'd7) ? '0 : (stage_data >> 32);
              pcm_count <= pcm_count + 7'd1;
              if (pcm_count == 7'd95) begin
                pcm_reinit <= cabac_mode;
                state <= cabac_mode ? M_CABAC_INIT : M_COMMIT_HDR;
              end
            end
          end

          M_T8_INTRA: begin
            if (step_fire) begin
              transform_8x8 <= flag_bit;
              mb_class <= flag_bit ? MB_I8X8 : MB_I4X4;
              state <= M_PRED_MODE;
            end
          end

          M_PRED_MODE: begin
            if (step_fire) begin
              if (mb_class == MB_I8X8) begin
                modes[mode_raster] <= mode_final;
                modes[mode_raster+4'd1] <= mode_final;
                modes[mode_raster+4'd4] <= mode_final;
                modes[mode_raster+4'd5] <= mode_final;
              end else begin
                modes[mode_raster] <= mode_final;
              end
              if (((mb_class == MB_I8X8) && (step == 5'd3)) || (step == 5'd15)) begin
                step  <= '0;
                state <= mono ? M_CBP : M_CHROMA_MODE;
              end else begin
                step <= step + 5'd1;
              end
            end
          end

          M_CHROMA_MODE: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
                chroma_mode <= code[1:0];
                state <= (mb_class == MB_I16X16) ? M_QP : M_CBP;
              end
            end
          end

          M_SUB_TYPE: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
                if (slice_type == SLICE_B) begin
                  {sub_part[step[1:0]], sub_pred[step[1:0]]} <= b_sub_type;
                end else begin
                  sub_part[step[1:0]] <= eg_code[1:0];
                  sub_pred[step[1:0]] <= PRED_L0;
                end
                if (step == 5'd3) begin
                  step  <= '0;
                  state <= M_REF;
                end else begin
                  step <= step + 5'd1;
                end
              end
            end
          end

          // Walk ref_idx of list 0 then list 1 over the partitions
          M_REF: begin
            if (step >= 5'(part_count)) begin
              step <= '0;
              if (list_index) begin
                list_index <= 1'b0;
                sub_index <= '0;
                component <= 1'b0;
                state <= M_MVD;
              end else begin
                list_index <= 1'b1;
              end
            end else if (!walk_ref_present) begin
              step <= step + 5'd1;
            end else if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
                for (int index = 0; index < 4; index++) begin
                  if (walk_mask[index]) begin
                    ref_idx[list_index][index] <= ((walk_refs == 6'd2) && !cabac_mode) ?
                        REF_IDX_W'(!window[WIN_BITS-1]) : eg_code[REF_IDX_W-1:0];
                  end
                end
                step <= step + 5'd1;
              end
            end
          end

          // Walk mvd of list 0 then list 1 over partitions and sub-partitions
          M_MVD: begin
            if (step >= 5'(part_count)) begin
              step <= '0;
              sub_index <= '0;
              if (list_index) begin
                list_index <= 1'b0;
                state <= M_CBP;
              end else begin
                list_index <= 1'b1;
              end
            end else if (!walk_uses) begin
              step <= step + 5'd1;
              sub_index <= '0;
            end else if (step_fire) begin
              if (component) begin
                mvd[list_index][walk_block].y <= mvd_value;
              end else begin
                mvd[list_index][walk_block].x <= mvd_value;
              end
              component <= !component;
              if (component) begin
                if ({1'b0, sub_index} == walk_subs - 3'd1) begin
                  sub_index <= '0;
                  step <= step + 5'd1;
                end else begin
                  sub_index <= sub_index + 2'd1;
                end
              end
            end
          end

          M_CBP: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
                cbp <= cbp_new;
                if ((cbp_new[3:0] != '0) && transform_8x8_mode &&
                    !((mb_class == MB_I4X4) || (mb_class == MB_I8X8)) && sub_whole &&
                    (!direct16 || direct_8x8_inference)) begin
                  state <= M_T8_INTER;
                end else if (cbp_new != '0) begin
                  state <= M_QP;
                end else begin
                  step  <= '0;
                  state <= M_COMMIT_WAIT;
                end
              end
            end
          end

          M_T8_INTER: begin
            if (step_fire) begin
              transform_8x8 <= flag_bit;
              state <= M_QP;
            end
          end

          M_QP: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
                qp <= qp_next;
                dqp_own <= (code != '0);
                state <= M_RESID;
              end
            end
          end

          // Wait for every residual block of the macroblock
          M_RESID: begin
            if (rs_done) begin
              step  <= '0;
              state <= M_COMMIT_WAIT;
            end
          end

          M_COMMIT_WAIT: begin
            if (coef_idle) begin
              step  <= '0;
              state <= (mb_class == MB_INTER) ? M_COMMIT_MVD : M_COMMIT_HDR;
            end
          end

          M_COMMIT_MVD: begin
            step <= step + 5'd1;
            if (step == 5'd3) begin
              state <= M_COMMIT_HDR;
            end
          end

          M_COMMIT_HDR: begin
            dqp_prev <= dqp_own;
            bank <= !bank;
            mb_count <= mb_count + 17'd1;
            mb_addr <= mb_addr + 1'b1;
            if (mb_x == MB_POS_W'(width_mbs - 1'b1)) begin
              mb_x <= '0;
              mb_y <= mb_y + 1'b1;
            end else begin
              mb_x <= mb_x + 1'b1;
            end
            step  <= '0;
            state <= M_NEXT;
          end

          // End the slice when the data runs out, else go on; CABAC reads end_of_slice_flag
          M_NEXT: begin
            if (cabac_mode) begin
              if (step_fire) begin
                state <= code[0] ? M_DRAIN : M_MB_START;
              end
            end else if (bits_ok) begin
              if (ended && (avail == '0)) begin
                state <= M_IDLE;
              end else if ((slice_type == SLICE_I) || (mb_class == MB_P_SKIP) ||
                           (mb_class == MB_B_SKIP)) begin
                state <= M_MB_START;
              end else begin
                state <= M_SKIP_RUN;
              end
            end
          end

          M_ERROR, M_DRAIN: begin
            if (rd_flush) begin
              state <= M_IDLE;
            end
          end

          default: state <= M_IDLE;
        endcase
      end

      // Skipped macroblocks leave empty edges
      if (state == M_SKIP_RUN) begin
        mb_class <= (slice_type == SLICE_B) ? MB_B_SKIP : MB_P_SKIP;
        part <= PART_16X16;
        part_pred <= '0;
        sub_part <= '0;
        sub_pred <= '0;
        ref_idx <= '0;
        modes <= {16{4'd2}};
        chroma_mode <= '0;
        intra16_mode <= '0;
        cbp <= '0;
        transform_8x8 <= 1'b0;
      end
    end
  end

endmodule
