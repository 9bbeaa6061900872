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

    // CABAC engine requests and the words lent to it
    input logic engine_bits_valid,
    input logic [31:0] engine_bits_data,
    input logic [5:0] engine_bits_count,
    input logic engine_bits_end,
    ntv_cabac_if.mbsyn cabac
);

  m_state_e state;

  // Slice parameters
  slice_type_e slice_type;
  logic [5:0] num_ref_l0;
  logic [5:0] num_ref_l1;
  logic constrained_intra;
  logic direct_8x8_inference;
  logic mono;
  logic field_pic;
  logic mbaff;
  logic mb_field;
  logic field_coded;
  logic field_inferred;
  logic [1:0] field_inc;
  logic intra_bad;
  logic top_held;
  logic hold_top;
  logic release_top;
  logic pair_begin;
  logic [MB_COLS_W-1:0] width_mbs;
  logic [MB_ADDR_W:0] pic_size;
  mb_addr_t first_mb;
  logic overrun;
  logic watchdog_expired;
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
  qp_t qp;
  logic [16:0] mb_count;
  logic bank;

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
  logic [6:0] pcm_count;
  logic pcm_zero;
  beat_t pcm_data;

  logic bits_ok;
  logic [16:0] eg_code;
  logic signed [15:0] mvd_value;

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
  logic [4:0] ahead_step;
  logic ahead_valid;
  logic ahead_taken;
  logic [3:0] ahead_cat;
  logic [1:0] ahead_cbf_inc;
  logic [1:0] ahead_cbf_inc_coded;
  logic coef_hold;
  logic [FOLLOW_CLASSES-1:0] follow_valid;
  el_kind_e [FOLLOW_CLASSES-1:0] follow_kind;
  logic transform_8x8_mode;
  logic [4:0] first_step;
  logic first_valid;
  logic first_block_taken;
  logic [3:0] first_cat;
  logic [1:0] first_cbf_inc;
  logic mode_pending;
  logic own_pair;
  logic own_pair_again;
  logic follow_pair;
  logic follow_pair_again;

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
      .field_pic(field_coded),
      .cabac(cabac_mode),
      .block_req(block_req),
      .block_done(block_done),
      .block_total(el_code[6:0]),
      .cabac_coef_we(cabac_coef_we),
      .cabac_coef_scan(cabac_coef_scan),
      .cabac_coef_level(cabac_coef_level),
      .dc_cbf(dc_cbf),
      .ahead_step(ahead_step),
      .ahead_valid(ahead_valid),
      .ahead_taken(ahead_taken),
      .coef_hold(coef_hold),
      .first_step(first_step),
      .first_valid(first_valid),
      .first_taken(first_block_taken),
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
      .mbaff(mbaff),
      .mb_field(mb_field),
      .mb_addr(mb_addr),
      .mb_x(mb_x),
      .mb_y(mb_y),
      .nbr_rd(nbr_rd),
      .latch_top(state == M_MB_TOP),
      .nbr_we(nbr_we),
      .pair_begin(pair_begin),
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
      .intra16_mode(intra16_mode),
      .dc_cbf(dc_cbf),
      .ref_idx(ref_idx),
      .mvd_abs(mvd_abs),
      .field_inferred(field_inferred),
      .field_inc(field_inc),
      .intra_bad(intra_bad),
      .cabac_nbr(cabac_nbr),
      .block_cat(block_cat),
      .cbf_inc(cbf_inc),
      .ahead_step(ahead_step),
      .ahead_cat(ahead_cat),
      .ahead_cbf_inc(ahead_cbf_inc),
      .ahead_cbf_inc_coded(ahead_cbf_inc_coded),
      .first_step(first_step),
      .first_cat(first_cat),
      .first_cbf_inc(first_cbf_inc),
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
      .field_pic(field_coded),
      .mb_field(mbaff && mb_field),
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

  // Macroblock fields and I_PCM words

  ntv_mbsyn_mbfields u_mbfields (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel),
      .state(state),
      .start(start),
      .fail(fail),
      .step_fire(step_fire),
      .value_bad(value_bad),
      .step(step),
      .list_index(list_index),
      .component(component),
      .start_qp(slice.slice_qp),
      .slice_type(slice_type),
      .mono(mono),
      .cabac_mode(cabac_mode),
      .window(window),
      .own_consume(own_consume),
      .code(code),
      .eg_code(eg_code[REF_IDX_W-1:0]),
      .mvd_value(mvd_value),
      .flag_bit(flag_bit),
      .qp_next(qp_next),
      .cbp_new(cbp_new),
      .type_intra(type_intra),
      .intra_code(intra_code),
      .inter_code(inter_code),
      .i16_code(i16_code),
      .i16_chroma(i16_chroma),
      .b_part_pred(b_part_pred),
      .b_sub_type(b_sub_type),
      .mode_raster(mode_raster),
      .mode_final(mode_final),
      .part_count(part_count),
      .walk_uses(walk_uses),
      .walk_block(walk_block),
      .walk_mask(walk_mask),
      .walk_refs(walk_refs),
      .walk_ref_present(walk_ref_present),
      .mb_class(mb_class),
      .part(part),
      .part_pred(part_pred),
      .sub_part(sub_part),
      .sub_pred(sub_pred),
      .ref_idx(ref_idx),
      .mvd(mvd),
      .modes(modes),
      .chroma_mode(chroma_mode),
      .intra16_mode(intra16_mode),
      .cbp(cbp),
      .transform_8x8(transform_8x8),
      .ref0_only(ref0_only),
      .direct16(direct16),
      .dqp_own(dqp_own),
      .qp(qp),
      .pcm_count(pcm_count),
      .pcm_zero(pcm_zero),
      .pcm_data(pcm_data)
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
      .part_count(part_count),
      .walk_uses(walk_uses),
      .walk_refs(walk_refs),
      .walk_ref_present(walk_ref_present),
      .pcm_zero(pcm_zero),
      .resid_error(rs_error),
      .watchdog_expired(watchdog_expired),
      .own_consume(own_consume),
      .fail(fail),
      .value_bad(value_bad),
      .qp_next(qp_next)
  );

  // Elements of a CABAC slice come from the engine, the rest from the window
  assign el_state = (state == M_CABAC_INIT) || (state == M_MB_TYPE) || (state == M_T8_INTRA) ||
      (state == M_PRED_MODE) || (state == M_CHROMA_MODE) || (state == M_CBP) || (state == M_QP) ||
      (state == M_NEXT) || (state == M_RESID) || (state == M_SKIP_RUN) || (state == M_SUB_TYPE) ||
      (state == M_REF) || (state == M_MVD) || (state == M_T8_INTER) || (state == M_FIELD);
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
        el_req  = !(mbaff && mb_addr[0]);
        el_kind = EL_END;
      end
      M_FIELD: begin
        el_req  = 1'b1;
        el_kind = EL_FIELD;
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

  // Elements that can follow the one in flight

  ntv_mbsyn_follow u_follow (
      .state(state),
      .step(step),
      .mb_class(mb_class),
      .slice_type(slice_type),
      .mono(mono),
      .mbaff(mbaff),
      .cabac_mode(cabac_mode),
      .transform_8x8_mode(transform_8x8_mode),
      .sub_whole(sub_whole),
      .direct16(direct16),
      .direct_8x8_inference(direct_8x8_inference),
      .first_valid(first_valid),
      .mode_pending(mode_pending),
      .follow_valid(follow_valid),
      .follow_kind(follow_kind),
      .own_pair(own_pair),
      .own_pair_again(own_pair_again),
      .follow_pair(follow_pair),
      .follow_pair_again(follow_pair_again)
  );

  ntv_mbsyn_cabac u_cabac (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel || (state == M_IDLE) || (state == M_ERROR)),
      .slice_type(slice_type),
      .init_idc(cabac_init_idc),
      .slice_qp(slice_qp),
      .mono(mono),
      .field_pic(field_coded),
      .mb_start(cabac_mode && (state == M_MB_TOP)),
      .el_req(el_req),
      .el_kind(el_kind),
      .nbr(cabac_nbr),
      .field_inc(field_inc),
      .dqp_prev(dqp_prev),
      .block_cat(block_cat),
      .cbf_inc(cbf_inc),
      .ref_inc(ref_inc),
      .mvd_inc(mvd_inc),
      .mvd_vertical(component),
      .follow_valid(follow_valid),
      .follow_kind(follow_kind),
      .follow_cat(first_cat),
      .follow_cbf_inc(first_cbf_inc),
      .first_block_taken(first_block_taken),
      .own_pair(own_pair),
      .own_pair_again(own_pair_again),
      .follow_pair(follow_pair),
      .follow_pair_again(follow_pair_again),
      .mode_pending(mode_pending),
      .ahead_valid(ahead_valid),
      .ahead_cat(ahead_cat),
      .ahead_cbf_inc(ahead_cbf_inc),
      .ahead_cbf_inc_coded(ahead_cbf_inc_coded),
      .ahead_taken(ahead_taken),
      .coef_hold(coef_hold),
      .el_done(el_done),
      .el_code(el_code),
      .el_bits(el_bits),
      .el_error(el_error),
      .coef_we(cabac_coef_we),
      .coef_scan(cabac_coef_scan),
      .coef_level(cabac_coef_level),
      .engine_bits_valid(engine_bits_valid),
      .engine_bits_data(engine_bits_data),
      .engine_bits_count(engine_bits_count),
      .engine_bits_end(engine_bits_end),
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

  // Record staging writes, commits and strobes

  ntv_mbsyn_stagectl u_stagectl (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .state(state),
      .bank(bank),
      .bank_busy(bank_busy),
      .overrun(overrun),
      .bad_slice(bad_slice),
      .mb_count(mb_count),
      .cabac_mode(cabac_mode),
      .slice_type(slice_type),
      .mbaff(mbaff),
      .mb_field(mb_field),
      .mb_addr(mb_addr),
      .mb_x(mb_x),
      .mb_y(mb_y),
      .ref_flags_l0(ref_flags[0][0]),
      .top_held(top_held),
      .hold_top(hold_top),
      .release_top(release_top),
      .step_fire(step_fire),
      .value_bad(value_bad),
      .bits_ok(bits_ok),
      .avail(avail),
      .ended(ended),
      .own_consume(own_consume),
      .step(step[1:0]),
      .intra_bad(intra_bad),
      .qp(qp),
      .header(header),
      .record_words(record_words),
      .mvd(mvd),
      .pcm_count(pcm_count),
      .pcm_zero(pcm_zero),
      .pcm_data(pcm_data),
      .coef_idle(coef_idle),
      .coef_word_we(coef_word_we),
      .coef_word_index(coef_word_index),
      .coef_word_data(coef_word_data),
      .bank_ready(bank_ready),
      .pair_begin(pair_begin),
      .rd_start(rd_start),
      .rd_flush(rd_flush),
      .coef_clear(coef_clear),
      .rs_start(rs_start),
      .coef_flush(coef_flush),
      .nbr_rd(nbr_rd),
      .nbr_we(nbr_we),
      .stage_we(stage_we),
      .stage_addr(stage_addr),
      .stage_data(stage_data),
      .commit(commit),
      .commit_bank(commit_bank),
      .commit_words(commit_words),
      .finish(finish),
      .busy(busy),
      .finish_bad(finish_bad),
      .finish_count(finish_count)
  );

  // Field macroblocks take field scans and significance contexts
  assign field_coded = field_pic || (mbaff && mb_field);

  // Macroblock layer state machine

  ntv_mbsyn_mbfsm u_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel),
      .start(start),
      .slice(slice),
      .pic(pic),
      .step_fire(step_fire),
      .value_bad(value_bad),
      .fail(fail),
      .bits_ok(bits_ok),
      .avail(avail),
      .ended(ended),
      .own_consume(own_consume),
      .rd_flush(rd_flush),
      .bank_ready(bank_ready),
      .coef_idle(coef_idle),
      .rs_done(rs_done),
      .end_of_slice(code[0]),
      .eg_code(eg_code),
      .flag_bit(flag_bit),
      .field_inferred(field_inferred),
      .intra_bad(intra_bad),
      .other_bank_ready(!bank_busy[!bank]),
      .type_intra(type_intra),
      .intra_code(intra_code),
      .inter_code(inter_code),
      .mb_class(mb_class),
      .direct16(direct16),
      .dqp_own(dqp_own),
      .cbp_new(cbp_new),
      .part_count(part_count),
      .walk_uses(walk_uses),
      .walk_subs(walk_subs),
      .walk_ref_present(walk_ref_present),
      .sub_whole(sub_whole),
      .pcm_count(pcm_count),
      .pcm_zero(pcm_zero),
      .state(state),
      .slice_type(slice_type),
      .num_ref_l0(num_ref_l0),
      .num_ref_l1(num_ref_l1),
      .constrained_intra(constrained_intra),
      .direct_8x8_inference(direct_8x8_inference),
      .transform_8x8_mode(transform_8x8_mode),
      .mono(mono),
      .field_pic(field_pic),
      .mbaff(mbaff),
      .mb_field(mb_field),
      .top_held(top_held),
      .hold_top(hold_top),
      .release_top(release_top),
      .width_mbs(width_mbs),
      .pic_size(pic_size),
      .first_mb(first_mb),
      .bad_slice(bad_slice),
      .cabac_mode(cabac_mode),
      .cabac_init_idc(cabac_init_idc),
      .slice_qp(slice_qp),
      .pcm_reinit(pcm_reinit),
      .dqp_prev(dqp_prev),
      .mb_addr(mb_addr),
      .mb_x(mb_x),
      .mb_y(mb_y),
      .mb_count(mb_count),
      .bank(bank),
      .overrun(overrun),
      .watchdog_expired(watchdog_expired),
      .step(step),
      .sub_index(sub_index),
      .list_index(list_index),
      .component(component)
  );

endmodule
