// Macroblock fields
module ntv_mbsyn_mbfields
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // Macroblock layer step
    input m_state_e state,
    input logic start,
    input logic fail,
    input logic step_fire,
    input logic value_bad,
    input logic [4:0] step,
    input logic list_index,
    input logic component,

    // Slice parameters
    input qp_t start_qp,
    input slice_type_e slice_type,
    input logic mono,
    input logic cabac_mode,

    // Decoded values
    input logic [WIN_BITS-1:0] window,
    input logic [USE_W-1:0] own_consume,
    input logic [16:0] code,
    input logic [REF_IDX_W-1:0] eg_code,
    input logic signed [15:0] mvd_value,
    input logic flag_bit,
    input qp_t qp_next,
    input logic [5:0] cbp_new,
    input logic type_intra,
    input logic [4:0] intra_code,
    input logic [4:0] inter_code,
    input logic [4:0] i16_code,
    input logic [1:0] i16_chroma,
    input logic [1:0][1:0] b_part_pred,
    input logic [3:0] b_sub_type,
    input logic [3:0] mode_raster,
    input logic [3:0] mode_final,
    input logic [2:0] part_count,
    input logic walk_uses,
    input logic [3:0] walk_block,
    input logic [3:0] walk_mask,
    input logic [5:0] walk_refs,
    input logic walk_ref_present,

    // Fields
    output mb_class_e mb_class,
    output part_e part,
    output logic [1:0][1:0] part_pred,
    output logic [3:0][1:0] sub_part,
    output logic [3:0][1:0] sub_pred,
    output logic [1:0][3:0][REF_IDX_W-1:0] ref_idx,
    output mv_t [1:0][15:0] mvd,
    output logic [15:0][3:0] modes,  // raster order
    output logic [1:0] chroma_mode,
    output logic [1:0] intra16_mode,
    output logic [5:0] cbp,
    output logic transform_8x8,
    output logic ref0_only,
    output logic direct16,
    output logic dqp_own,
    output qp_t qp,

    // I_PCM samples, four per cycle into record words
    output logic [6:0] pcm_count,
    output logic pcm_zero,
    output beat_t pcm_data
);

  beat_t pcm_word;

  // Monochrome I_PCM leaves the chroma words zero
  assign pcm_zero = mono && (pcm_count >= 7'd64);

  always_comb begin
    pcm_data = pcm_word;
    pcm_data[224+:32] = {
      window[WIN_BITS-25-:8], window[WIN_BITS-17-:8], window[WIN_BITS-9-:8], window[WIN_BITS-1-:8]
    };
    if (pcm_zero) begin
      pcm_data = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
      dqp_own <= 1'b0;
      qp <= '0;
      pcm_word <= '0;
      pcm_count <= '0;
    end else if (!cancel && !(fail && (state != M_ERROR))) begin
      case (state)
        M_IDLE: begin
          if (start) begin
            qp <= start_qp;
          end
        end

        // Clear the fields of the previous macroblock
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
        end

        // Class and partitions of mb_type
        M_MB_TYPE: begin
          if (step_fire && !value_bad) begin
            if (type_intra) begin
              if (intra_code == 5'd0) begin
                mb_class <= MB_I4X4;
              end else if (intra_code == 5'd25) begin
                mb_class <= MB_IPCM;
              end else begin
                mb_class <= MB_I16X16;
                intra16_mode <= i16_code[1:0];
                cbp <= {i16_chroma, (i16_code >= 5'd12) ? 4'hF : 4'h0};
              end
            end else if (slice_type == SLICE_P) begin
              mb_class <= MB_INTER;
              case (inter_code)
                5'd0: begin
                  part <= PART_16X16;
                  part_pred <= {2'b00, PRED_L0};
                end
                5'd1, 5'd2: begin
                  part <= (inter_code == 5'd1) ? PART_16X8 : PART_8X16;
                  part_pred <= {PRED_L0, PRED_L0};
                end
                default: begin
                  part <= PART_8X8;
                  ref0_only <= (inter_code == 5'd4);
                end
              endcase
            end else begin
              if (inter_code == 5'd0) begin
                mb_class <= MB_B_DIRECT;
                direct16 <= 1'b1;
              end else if (inter_code <= 5'd3) begin
                mb_class <= MB_INTER;
                part <= PART_16X16;
                part_pred <= {2'b00, inter_code[1:0]};
              end else if (inter_code == 5'd22) begin
                mb_class <= MB_INTER;
                part <= PART_8X8;
              end else begin
                mb_class <= MB_INTER;
                part <= inter_code[0] ? PART_8X16 : PART_16X8;
                part_pred <= b_part_pred;
              end
            end
          end
        end

        M_PCM_ALIGN: begin
          if (step_fire) begin
            pcm_count <= '0;
            pcm_word  <= '0;
          end
        end

        M_PCM: begin
          if ((own_consume != '0) || pcm_zero) begin
            pcm_word  <= (pcm_count[2:0] == 3'd7) ? '0 : (pcm_data >> 32);
            pcm_count <= pcm_count + 7'd1;
          end
        end

        M_T8_INTRA: begin
          if (step_fire) begin
            transform_8x8 <= flag_bit;
            mb_class <= flag_bit ? MB_I8X8 : MB_I4X4;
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
          end
        end

        M_CHROMA_MODE: begin
          if (step_fire && !value_bad) begin
            chroma_mode <= code[1:0];
          end
        end

        M_SUB_TYPE: begin
          if (step_fire && !value_bad) begin
            if (slice_type == SLICE_B) begin
              {sub_part[step[1:0]], sub_pred[step[1:0]]} <= b_sub_type;
            end else begin
              sub_part[step[1:0]] <= eg_code[1:0];
              sub_pred[step[1:0]] <= PRED_L0;
            end
          end
        end

        // ref_idx of the partition at step, copied to its 8x8 blocks
        M_REF: begin
          if ((step < 5'(part_count)) && walk_ref_present && step_fire && !value_bad) begin
            for (int index = 0; index < 4; index++) begin
              if (walk_mask[index]) begin
                ref_idx[list_index][index] <= ((walk_refs == 6'd2) && !cabac_mode) ?
                    REF_IDX_W'(!window[WIN_BITS-1]) : eg_code[REF_IDX_W-1:0];
              end
            end
          end
        end

        M_MVD: begin
          if ((step < 5'(part_count)) && walk_uses && step_fire) begin
            if (component) begin
              mvd[list_index][walk_block].y <= mvd_value;
            end else begin
              mvd[list_index][walk_block].x <= mvd_value;
            end
          end
        end

        M_CBP: begin
          if (step_fire && !value_bad) begin
            cbp <= cbp_new;
          end
        end

        M_T8_INTER: begin
          if (step_fire) begin
            transform_8x8 <= flag_bit;
          end
        end

        M_QP: begin
          if (step_fire && !value_bad) begin
            qp <= qp_next;
            dqp_own <= (code != '0);
          end
        end

        // Skipped macroblocks leave empty edges
        M_SKIP_RUN: begin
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

        default: begin
        end
      endcase
    end
  end

endmodule
