// Macroblock syntax decoder definitions
package ntv_mbsyn_pkg;
  import ntv_pkg::*;

  // Bit window
  localparam int unsigned WIN_BITS = 96;
  localparam int unsigned WIN_COUNT_W = 7;
  localparam int unsigned STEP_BITS = 33;
  localparam int unsigned USE_W = 6;

  // Record staging
  localparam int unsigned STAGE_BANKS = 2;
  localparam int unsigned STAGE_WORDS = 64;
  localparam int unsigned STAGE_ADDR_W = 7;
  localparam int unsigned STAGE_WORD_W = 6;

  // Residual block sequence of a macroblock: luma DC, 16 luma blocks, chroma DC, chroma AC
  localparam logic [4:0] SEQ_LUMA_DC = 5'd0;
  localparam logic [4:0] SEQ_CB_DC = 5'd17;
  localparam logic [4:0] SEQ_CR_DC = 5'd18;
  localparam logic [4:0] SEQ_LAST = 5'd26;

  // Macroblock layer states
  typedef enum logic [4:0] {
    M_IDLE,
    M_LOCATE,
    M_SKIP_RUN,
    M_SKIP_MB,
    M_MB_START,
    M_MB_TOP,
    M_MB_TYPE,
    M_PCM_ALIGN,
    M_PCM,
    M_T8_INTRA,
    M_PRED_MODE,
    M_CHROMA_MODE,
    M_SUB_TYPE,
    M_REF,
    M_MVD,
    M_CBP,
    M_T8_INTER,
    M_QP,
    M_RESID,
    M_COMMIT_WAIT,
    M_COMMIT_MVD,
    M_COMMIT_HDR,
    M_NEXT,
    M_ERROR,
    M_CABAC_ALIGN,
    M_CABAC_INIT,
    M_DRAIN,
    M_FIELD
  } m_state_e;

  // CABAC syntax elements
  typedef enum logic [4:0] {
    EL_INIT,
    EL_REINIT,
    EL_MB_TYPE_I,
    EL_T8,
    EL_PRED_MODE,
    EL_CHROMA_MODE,
    EL_CBP,
    EL_QP,
    EL_END,
    EL_BLOCK,
    EL_SKIP,
    EL_MB_TYPE_P,
    EL_SUB_P,
    EL_REF,
    EL_MVD,
    EL_MB_TYPE_B,
    EL_SUB_B,
    EL_FIELD
  } el_kind_e;

  // absMvdComp saturated at 66, so that halving for a frame neighbor of a field macroblock still
  // reaches the top context
  localparam int unsigned MVD_SUM_W = 7;
  localparam int unsigned MVD_SATURATE = 66;

  // mvd_l0 and mvd_l1 range of H.264 7.4.5.1 in quarter samples, both components
  localparam int MVD_MIN = -32768;
  localparam int MVD_MAX = 32767;

  // Classes of an element's value that lead to different following elements
  localparam int unsigned FOLLOW_CLASSES = 4;

  // CABAC element sequencer position, with the bins of the element so far. An intra mode
  // position uses suffix and mvd_y to allow a pair with the next mode, for itself and for the
  // mode two after it.
  typedef struct packed {
    el_kind_e kind;
    logic [6:0] bin_index;
    logic [15:0] hist;
    logic suffix;  // intra mb_type after a P or B prefix
    cabac_ctx_t suffix_base;
    logic [4:0] code_offset;
    logic mvd_y;
    logic [15:0] mvd_abs;
    logic [3:0] cat;  // residual block category
    cabac_op_e op;
    cabac_ctx_t ctx;
  } seq_t;

  // One ntv_cabac request
  typedef struct packed {
    cabac_op_e op;
    cabac_ctx_t ctx0;
    cabac_ctx_t ctx1_if0;
    cabac_ctx_t ctx1_if1;
    logic two_if0;
    logic two_if1;
    logic [3:0] cat;
  } seq_req_t;

  // Outcome of one bin
  typedef struct packed {
    seq_t next;
    logic finish;
    logic [16:0] code;
    logic [3:0] bits;
    logic [1:0] follow_sel;  // which following element the value leads to
    logic follow_none;
  } seq_adv_t;

  // Outcome of a response, with the request that follows it
  typedef struct packed {
    seq_adv_t adv;
    seq_req_t req;
    logic follow;  // the element ends and req is the first request of the next one
    logic pair;  // an intra mode flag of 1 with the next mode's flag as the second bin
    logic pair_done;  // the next mode ended with that bin too
  } seq_cand_t;

  // Neighbor facts for CABAC context increments
  typedef struct packed {
    logic skip;
    logic direct16;  // B_Skip or B_Direct_16x16
    logic [1:0][3:0] ref_gt0;  // refIdx above 0 per list and 8x8 block
    logic [1:0][3:0] ref_gt1;  // refIdx above 1, for a field neighbor of a frame macroblock
    logic [1:0][3:0][1:0][MVD_SUM_W-1:0] mvd_edge;  // absMvdComp per list, edge block, component
    logic i_nxn;
    logic t8;
    logic chroma_nz;
    logic [5:0] cbp;  // I_PCM as luma 15 and chroma 2
    logic [2:0] dc_cbf;  // luma, Cb, Cr DC
  } cabac_fact_t;

  typedef struct packed {
    logic left_avail;
    logic top_avail;
    cabac_fact_t left;
    cabac_fact_t top;
  } cabac_nbr_t;

  // Residual block kinds
  typedef enum logic [1:0] {
    SCAN_4X4 = 2'd0,
    SCAN_8X8 = 2'd1,
    SCAN_CHROMA_DC = 2'd2
  } scan_e;

  // One residual block request
  typedef struct packed {
    logic [2:0] token_table;  // 0-3 by nC, 4 chroma DC
    logic [4:0] max_coef;  // 4, 15 or 16
    logic start_one;  // AC block, scan index starts at 1
    logic eight;  // one of the four interleaved parts of an 8x8 block
    logic [1:0] interleave;
  } resid_req_t;

  // Neighbor line buffer entry, bottom row of a macroblock
  typedef struct packed {
    cabac_fact_t cabac;
    logic inter;
    logic [3:0][3:0] modes;
    logic [1:0][4:0] total_cr;
    logic [1:0][4:0] total_cb;
    logic [3:0][4:0] total_luma;
  } nbr_t;

  localparam int unsigned NBR_W = $bits(nbr_t);

  // Map a raster 4x4 position (y * 4 + x) to luma4x4BlkIdx and back
  function automatic logic [3:0] raster_to_blk(input logic [3:0] raster);
    return {raster[3], raster[1], raster[2], raster[0]};
  endfunction

  function automatic logic [3:0] blk_to_raster(input logic [3:0] blk);
    return {blk[3], blk[1], blk[2], blk[0]};
  endfunction

  // Raster position of a 4x4 scan index, frame or field scan
  function automatic logic [5:0] scan4_position(input logic [3:0] index, input logic field);
    logic [3:0] position;
    if (field) begin
      case (index)
        4'd0: position = 4'd0;
        4'd1: position = 4'd4;
        4'd2: position = 4'd1;
        4'd3: position = 4'd8;
        4'd4: position = 4'd12;
        4'd5: position = 4'd5;
        4'd6: position = 4'd9;
        4'd7: position = 4'd13;
        4'd8: position = 4'd2;
        4'd9: position = 4'd6;
        4'd10: position = 4'd10;
        4'd11: position = 4'd14;
        4'd12: position = 4'd3;
        4'd13: position = 4'd7;
        4'd14: position = 4'd11;
        default: position = 4'd15;
      endcase
    end else begin
      position = ZIGZAG_4X4[index];
    end
    return {2'b00, position};
  endfunction

  // Raster position of an 8x8 scan index, frame or field scan
  function automatic logic [5:0] scan8_position(input logic [5:0] index, input logic field);
    localparam logic [63:0][5:0] FIELD_SCAN = {
      6'd63,
      6'd55,
      6'd47,
      6'd39,
      6'd31,
      6'd23,
      6'd62,
      6'd54,
      6'd46,
      6'd38,
      6'd15,
      6'd7,
      6'd30,
      6'd61,
      6'd53,
      6'd45,
      6'd37,
      6'd22,
      6'd14,
      6'd29,
      6'd60,
      6'd52,
      6'd44,
      6'd36,
      6'd21,
      6'd6,
      6'd13,
      6'd28,
      6'd59,
      6'd51,
      6'd43,
      6'd35,
      6'd20,
      6'd5,
      6'd12,
      6'd27,
      6'd58,
      6'd50,
      6'd42,
      6'd34,
      6'd19,
      6'd4,
      6'd11,
      6'd26,
      6'd57,
      6'd49,
      6'd41,
      6'd18,
      6'd3,
      6'd10,
      6'd33,
      6'd56,
      6'd48,
      6'd40,
      6'd25,
      6'd2,
      6'd17,
      6'd32,
      6'd24,
      6'd9,
      6'd1,
      6'd16,
      6'd8,
      6'd0
    };
    return field ? FIELD_SCAN[index] : ZIGZAG_8X8[index];
  endfunction

  // Coded block pattern of me(v), H.264 Table 9-4
  function automatic logic [5:0] cbp_map(input logic [5:0] code, input logic intra,
                                         input logic mono);
    localparam logic [47:0][5:0] INTRA_CBP = {
      6'd41,
      6'd38,
      6'd40,
      6'd36,
      6'd34,
      6'd33,
      6'd32,
      6'd25,
      6'd22,
      6'd9,
      6'd6,
      6'd24,
      6'd20,
      6'd18,
      6'd17,
      6'd8,
      6'd4,
      6'd2,
      6'd1,
      6'd44,
      6'd42,
      6'd37,
      6'd35,
      6'd28,
      6'd26,
      6'd21,
      6'd19,
      6'd12,
      6'd10,
      6'd5,
      6'd3,
      6'd16,
      6'd46,
      6'd45,
      6'd43,
      6'd39,
      6'd14,
      6'd13,
      6'd11,
      6'd7,
      6'd30,
      6'd29,
      6'd27,
      6'd23,
      6'd0,
      6'd15,
      6'd31,
      6'd47
    };
    localparam logic [47:0][5:0] INTER_CBP = {
      6'd41,
      6'd38,
      6'd25,
      6'd22,
      6'd30,
      6'd29,
      6'd27,
      6'd23,
      6'd28,
      6'd26,
      6'd21,
      6'd19,
      6'd24,
      6'd20,
      6'd18,
      6'd17,
      6'd46,
      6'd45,
      6'd43,
      6'd39,
      6'd40,
      6'd36,
      6'd34,
      6'd33,
      6'd44,
      6'd42,
      6'd37,
      6'd35,
      6'd31,
      6'd9,
      6'd6,
      6'd14,
      6'd13,
      6'd11,
      6'd7,
      6'd47,
      6'd15,
      6'd12,
      6'd10,
      6'd5,
      6'd3,
      6'd32,
      6'd8,
      6'd4,
      6'd2,
      6'd1,
      6'd16,
      6'd0
    };
    localparam logic [15:0][3:0] INTRA_MONO_CBP = {
      4'd9,
      4'd6,
      4'd8,
      4'd4,
      4'd2,
      4'd1,
      4'd12,
      4'd10,
      4'd5,
      4'd3,
      4'd14,
      4'd13,
      4'd11,
      4'd7,
      4'd0,
      4'd15
    };
    localparam logic [15:0][3:0] INTER_MONO_CBP = {
      4'd9,
      4'd6,
      4'd14,
      4'd13,
      4'd11,
      4'd7,
      4'd15,
      4'd12,
      4'd10,
      4'd5,
      4'd3,
      4'd8,
      4'd4,
      4'd2,
      4'd1,
      4'd0
    };
    if (mono) begin
      return {2'b00, intra ? INTRA_MONO_CBP[code[3:0]] : INTER_MONO_CBP[code[3:0]]};
    end
    return intra ? INTRA_CBP[code] : INTER_CBP[code];
  endfunction

endpackage
