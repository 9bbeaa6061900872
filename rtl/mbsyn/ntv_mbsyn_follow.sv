// Elements that follow a CABAC element
module ntv_mbsyn_follow
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input m_state_e state,
    input logic [4:0] step,
    input mb_class_e mb_class,
    input slice_type_e slice_type,
    input logic mono,
    input logic mbaff,
    input logic cabac_mode,
    input logic transform_8x8_mode,
    input logic sub_whole,
    input logic direct16,
    input logic direct_8x8_inference,
    input logic first_valid,
    input logic mode_pending,

    output logic [FOLLOW_CLASSES-1:0] follow_valid,
    output el_kind_e [FOLLOW_CLASSES-1:0] follow_kind,
    output logic own_pair,
    output logic own_pair_again,
    output logic follow_pair,
    output logic follow_pair_again
);

  logic [4:0] mode_index;
  logic [4:0] mode_last;
  logic t8_inter;

  // Intra modes that can share a request with the next one, counting a mode still being handed
  // over by the sequencer
  assign mode_index = step + 5'(mode_pending);
  assign mode_last = (mb_class == MB_I8X8) ? 5'd3 : 5'd15;
  assign own_pair = (state == M_PRED_MODE) && (mode_index + 5'd2 <= mode_last);
  assign own_pair_again = (state == M_PRED_MODE) && (mode_index + 5'd4 <= mode_last);
  assign follow_pair = (state == M_PRED_MODE) ? (mode_index + 5'd3 <= mode_last) :
      ((state == M_T8_INTRA) || (state == M_MB_TYPE));
  assign follow_pair_again = (state == M_PRED_MODE) && (mode_index + 5'd5 <= mode_last);

  // transform_size_8x8_flag follows a coded_block_pattern with luma
  assign t8_inter = transform_8x8_mode && !((mb_class == MB_I4X4) || (mb_class == MB_I8X8)) &&
      sub_whole && (!direct16 || direct_8x8_inference);

  // Elements after the one in flight, per class of its value, wherever the macroblock layer goes
  // straight from one to the other. The skip flag of an MBAFF pair is left out because the
  // neighbors of mb_type wait for mb_field_decoding_flag.
  always_comb begin
    follow_valid = '0;
    follow_kind  = {FOLLOW_CLASSES{EL_PRED_MODE}};
    case (state)
      M_SKIP_RUN: begin
        follow_valid[0] = !mbaff;
        follow_kind[0]  = (slice_type == SLICE_B) ? EL_MB_TYPE_B : EL_MB_TYPE_P;
      end
      M_MB_TYPE: begin
        follow_valid[1:0] = 2'b11;
        follow_kind[0] = transform_8x8_mode ? EL_T8 : EL_PRED_MODE;
        follow_kind[1] = mono ? EL_QP : EL_CHROMA_MODE;
        follow_valid[2] = (slice_type != SLICE_I);
        follow_kind[2] = (slice_type == SLICE_B) ? EL_CBP : EL_SUB_P;
        follow_valid[3] = (slice_type == SLICE_B);
        follow_kind[3] = EL_SUB_B;
      end
      M_T8_INTRA: follow_valid[0] = 1'b1;
      M_PRED_MODE: begin
        follow_valid[0] = 1'b1;
        if (mode_index == mode_last) begin
          follow_kind[0] = mono ? EL_CBP : EL_CHROMA_MODE;
        end
      end
      M_CHROMA_MODE: begin
        follow_valid[0] = 1'b1;
        follow_kind[0]  = (mb_class == MB_I16X16) ? EL_QP : EL_CBP;
      end
      M_SUB_TYPE: begin
        follow_valid[0] = (step != 5'd3);
        follow_kind[0]  = (slice_type == SLICE_B) ? EL_SUB_B : EL_SUB_P;
      end
      M_CBP: begin
        follow_valid[1:0] = 2'b11;
        follow_kind[0] = t8_inter ? EL_T8 : EL_QP;
        follow_kind[1] = EL_QP;
      end
      M_T8_INTER: begin
        follow_valid[0] = 1'b1;
        follow_kind[0]  = EL_QP;
      end
      M_QP: begin
        follow_valid[0] = first_valid;
        follow_kind[0]  = EL_BLOCK;
      end
      default: begin
      end
    endcase
    follow_valid = follow_valid & {FOLLOW_CLASSES{cabac_mode}};
  end

endmodule
