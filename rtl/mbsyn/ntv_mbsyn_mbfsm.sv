// Macroblock layer state machine
module ntv_mbsyn_mbfsm
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // Slice start; the records carry fields for other units
    input logic start,
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_rec_t slice,
    input pic_rec_t pic,
    /* verilator lint_on UNUSEDSIGNAL */

    // Outcome of the current step
    input logic step_fire,
    input logic value_bad,
    input logic fail,
    input logic bits_ok,
    input logic [WIN_COUNT_W-1:0] avail,
    input logic ended,
    input logic [USE_W-1:0] own_consume,
    input logic rd_flush,
    input logic bank_ready,
    input logic coef_idle,
    input logic rs_done,
    input logic end_of_slice,
    input logic [16:0] eg_code,
    input logic flag_bit,
    input logic field_inferred,
    input logic intra_bad,
    input logic other_bank_ready,

    // Macroblock type and partition walk
    input logic type_intra,
    input logic [4:0] intra_code,
    input logic [4:0] inter_code,
    input mb_class_e mb_class,
    input logic direct16,
    input logic dqp_own,
    input logic [5:0] cbp_new,
    input logic [2:0] part_count,
    input logic walk_uses,
    input logic [2:0] walk_subs,
    input logic walk_ref_present,
    input logic sub_whole,
    input logic [6:0] pcm_count,
    input logic pcm_zero,

    // State and slice parameters
    output m_state_e state,
    output slice_type_e slice_type,
    output logic [5:0] num_ref_l0,
    output logic [5:0] num_ref_l1,
    output logic constrained_intra,
    output logic direct_8x8_inference,
    output logic transform_8x8_mode,
    output logic mono,
    output logic field_pic,
    output logic mbaff,
    output logic mb_field,
    output logic top_held,
    output logic hold_top,
    output logic release_top,
    output logic [MB_COLS_W-1:0] width_mbs,
    output logic [MB_ADDR_W:0] pic_size,
    output mb_addr_t first_mb,
    output logic bad_slice,
    output logic cabac_mode,
    output logic [1:0] cabac_init_idc,
    output qp_t slice_qp,
    output logic pcm_reinit,
    output logic dqp_prev,

    // Position and walk indices
    output mb_addr_t mb_addr,
    output logic [MB_POS_W-1:0] mb_x,
    output logic [MB_POS_W-1:0] mb_y,
    output logic [16:0] mb_count,
    output logic bank,
    output logic overrun,
    output logic watchdog_expired,
    output logic [4:0] step,  // intra block, partition or MVD word index
    output logic [1:0] sub_index,
    output logic list_index,
    output logic component
);

  logic end_mb_valid;
  mb_addr_t end_mb;
  logic [MB_ADDR_W:0] locate_rest;
  logic [16:0] skip_count;
  logic [15:0] watchdog;
  logic pair_field;
  logic bottom;
  logic [MB_POS_W-1:0] next_x;
  logic [MB_POS_W-1:0] next_y;

  assign watchdog_expired = (watchdog == 16'hFFFF);
  assign bottom = mbaff && mb_addr[0];

  // A CAVLC skip run infers the flag of each pair it starts
  assign mb_field = (mbaff && !bottom && (state == M_SKIP_MB) && !cabac_mode) ? field_inferred :
      pair_field;

  // A skipped top macroblock waits for its pair's flag, and for its bottom macroblock to decode
  assign hold_top = (state == M_SKIP_MB) && !overrun && bank_ready && mbaff && !bottom &&
      (skip_count == 17'd1);
  assign release_top = top_held && bottom && other_bank_ready && !fail &&
      ((state == M_COMMIT_HDR) || ((state == M_SKIP_MB) && !overrun));

  // Next macroblock position; MBAFF walks pairs, top then bottom
  always_comb begin
    next_x = mb_x;
    next_y = mb_y;
    if (mbaff && !mb_addr[0]) begin
      next_y = mb_y + 1'b1;
    end else if (mb_x == MB_POS_W'(width_mbs - 1'b1)) begin
      next_x = '0;
      next_y = mb_y + 1'b1;
    end else begin
      next_x = mb_x + 1'b1;
      next_y = mbaff ? (mb_y - 1'b1) : mb_y;
    end
  end

  // A slice that goes on past the first macroblock of the next slice is bad
  assign overrun = end_mb_valid && (mb_addr >= end_mb);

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
      mbaff <= 1'b0;
      pair_field <= 1'b0;
      top_held <= 1'b0;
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
      mb_addr <= '0;
      mb_x <= '0;
      mb_y <= '0;
      locate_rest <= '0;
      skip_count <= '0;
      mb_count <= '0;
      bank <= 1'b0;
      watchdog <= '0;
      step <= '0;
      sub_index <= '0;
      list_index <= 1'b0;
      component <= 1'b0;
    end else if (cancel) begin
      state <= M_IDLE;
      top_held <= 1'b0;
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
              mbaff <= slice.mbaff;
              pair_field <= 1'b0;
              top_held <= 1'b0;
              width_mbs <= pic.width_mbs;
              pic_size <= (MB_ADDR_W + 1)'((MB_ADDR_W + 1)'(pic.width_mbs) *
                  ((pic.structure != FIELD_FRAME) ? ((MB_ADDR_W + 1)'(pic.height_mbs) >> 1) :
                  (MB_ADDR_W + 1)'(pic.height_mbs)));
              first_mb <= slice.first_mb;
              end_mb_valid <= slice.end_mb_valid;
              end_mb <= slice.end_mb;
              mb_addr <= slice.first_mb;
              locate_rest <= slice.mbaff ? {2'b00, slice.first_mb[MB_ADDR_W-1:1]} : {1'b0, slice.first_mb};
              mb_x <= '0;
              mb_y <= '0;
              mb_count <= '0;
              cabac_mode <= slice.cabac;
              cabac_init_idc <= slice.cabac_init_idc;
              slice_qp <= slice.slice_qp;
              pcm_reinit <= 1'b0;
              dqp_prev <= 1'b0;
              bad_slice <= (pic.width_mbs == '0);
              state <= (pic.width_mbs == '0) ? M_ERROR : M_LOCATE;
            end
          end

          // Find the first macroblock's row by repeated subtraction
          M_LOCATE: begin
            if ({1'b0, first_mb} >= pic_size) begin
              state <= M_ERROR;
            end else if (locate_rest >= (MB_ADDR_W + 1)'(width_mbs)) begin
              locate_rest <= locate_rest - (MB_ADDR_W + 1)'(width_mbs);
              mb_y <= mb_y + (mbaff ? MB_POS_W'(2) : MB_POS_W'(1));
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
                  if (!cabac_mode) begin
                    state <= M_MB_START;
                  end else begin
                    state <= (mbaff && (!bottom || top_held)) ? M_FIELD : M_MB_TYPE;
                  end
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
            end else if (top_held && bottom) begin
              if (release_top) begin
                top_held <= 1'b0;
                mb_count <= mb_count + 17'd1;
              end
            end else if (bank_ready) begin
              dqp_prev   <= 1'b0;
              pair_field <= mb_field;
              if (hold_top) begin
                top_held <= 1'b1;
              end else begin
                bank <= !bank;
                mb_count <= mb_count + 17'd1;
              end
              skip_count <= skip_count - 17'd1;
              mb_addr <= mb_addr + 1'b1;
              mb_x <= next_x;
              mb_y <= next_y;
              if (skip_count == 17'd1) begin
                state <= M_NEXT;
              end
            end
          end

          M_MB_START: begin
            if (({1'b0, mb_addr} >= pic_size) || overrun) begin
              state <= M_ERROR;
            end else if (bank_ready) begin
              if (mbaff && !bottom) begin
                pair_field <= field_inferred;
              end
              state <= M_MB_TOP;
            end
          end

          M_MB_TOP: begin
            step <= '0;
            sub_index <= '0;
            list_index <= 1'b0;
            component <= 1'b0;
            if (mbaff && (!bottom || top_held) && !(cabac_mode && (slice_type != SLICE_I))) begin
              state <= M_FIELD;
            end else begin
              state <= (cabac_mode && (slice_type != SLICE_I)) ? M_SKIP_RUN : M_MB_TYPE;
            end
          end

          M_FIELD: begin
            if (step_fire) begin
              pair_field <= flag_bit;
              state <= M_MB_TYPE;
            end
          end

          M_MB_TYPE: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else if (type_intra) begin
                if (intra_code == 5'd0) begin
                  state <= transform_8x8_mode ? M_T8_INTRA : M_PRED_MODE;
                end else if (intra_code == 5'd25) begin
                  state <= M_PCM_ALIGN;
                end else begin
                  state <= mono ? M_QP : M_CHROMA_MODE;
                end
              end else if (slice_type == SLICE_P) begin
                state <= (inter_code <= 5'd2) ? M_REF : M_SUB_TYPE;
              end else if (inter_code == 5'd0) begin
                state <= M_CBP;
              end else if (inter_code == 5'd22) begin
                state <= M_SUB_TYPE;
              end else begin
                state <= M_REF;
              end
            end
          end

          M_PCM_ALIGN: begin
            if (step_fire) begin
              state <= M_PCM;
            end
          end

          // Read 384 samples, four per cycle
          M_PCM: begin
            if ((own_consume != '0) || pcm_zero) begin
              if (pcm_count == 7'd95) begin
                pcm_reinit <= cabac_mode;
                state <= cabac_mode ? M_CABAC_INIT : M_COMMIT_HDR;
              end
            end
          end

          M_T8_INTRA: begin
            if (step_fire) begin
              state <= M_PRED_MODE;
            end
          end

          M_PRED_MODE: begin
            if (step_fire) begin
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
                state <= (mb_class == MB_I16X16) ? M_QP : M_CBP;
              end
            end
          end

          M_SUB_TYPE: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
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
            end else if (step_fire && value_bad) begin
              state <= M_ERROR;
            end else if (step_fire) begin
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
              state <= M_QP;
            end
          end

          M_QP: begin
            if (step_fire) begin
              if (value_bad) begin
                state <= M_ERROR;
              end else begin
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
            if (intra_bad) begin
              state <= M_ERROR;
            end else if (coef_idle) begin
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
            if (top_held) begin
              if (release_top) begin
                top_held <= 1'b0;
                mb_count <= mb_count + 17'd1;
              end
            end else begin
              dqp_prev <= dqp_own;
              bank <= !bank;
              mb_count <= mb_count + 17'd1;
              mb_addr <= mb_addr + 1'b1;
              mb_x <= next_x;
              mb_y <= next_y;
              step <= '0;
              state <= M_NEXT;
            end
          end

          // End the slice when the data runs out, else go on; CABAC reads end_of_slice_flag,
          // in MBAFF after bottom macroblocks only
          M_NEXT: begin
            if (cabac_mode) begin
              if (mbaff && mb_addr[0]) begin
                state <= M_MB_START;
              end else if (step_fire) begin
                state <= end_of_slice ? M_DRAIN : M_MB_START;
              end
            end else if (bits_ok) begin
              if (ended && (avail == '0)) begin
                state <= (mbaff && mb_addr[0]) ? M_ERROR : M_IDLE;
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
    end
  end

endmodule
