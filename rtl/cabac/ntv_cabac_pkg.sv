// CABAC engine types and tables
package ntv_cabac_pkg;

  import ntv_pkg::*;

  localparam int unsigned STATE_W = 6;
  localparam int unsigned RANGE_W = 9;
  localparam int unsigned RLPS_W = 8;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned ROW_CTXS = 8;
  localparam int unsigned ROW_W = 7;
  localparam int unsigned ROWS = 128;
  localparam int unsigned POS_W = 6;
  localparam int unsigned LEVEL_PREFIX_MAX = 14;

  typedef logic [STATE_W-1:0] state_t;
  typedef logic [RANGE_W-1:0] range_t;

  // One context: probability state and most probable symbol
  typedef struct packed {
    state_t state;
    logic   mps;
  } ctx_state_t;

  typedef ctx_state_t [ROW_CTXS-1:0] ctx_row_t;

  // Prepared probability: rLPS and LPS renormalization shift per range quarter
  typedef struct packed {
    logic mps;
    logic [3:0][RLPS_W-1:0] rlps;
    logic [3:0][SHIFT_W-1:0] shift;
  } cabac_prob_t;

  // Prepared probability with the state it came from
  typedef struct packed {
    state_t state;
    cabac_prob_t prob;
  } cabac_opt_t;

  // ctxIdxOffset values, H.264 Table 9-34
  localparam cabac_ctx_t SIG_FRAME_BASE = 10'd105;
  localparam cabac_ctx_t LAST_FRAME_BASE = 10'd166;
  localparam cabac_ctx_t ABS_BASE = 10'd227;
  localparam cabac_ctx_t SIG_FIELD_BASE = 10'd277;
  localparam cabac_ctx_t LAST_FIELD_BASE = 10'd338;
  localparam cabac_ctx_t SIG8X8_FRAME_BASE = 10'd402;
  localparam cabac_ctx_t LAST8X8_FRAME_BASE = 10'd417;
  localparam cabac_ctx_t ABS8X8_BASE = 10'd426;
  localparam cabac_ctx_t SIG8X8_FIELD_BASE = 10'd436;
  localparam cabac_ctx_t LAST8X8_FIELD_BASE = 10'd451;

  // Engine phases
  typedef enum logic [3:0] {
    PH_IDLE,
    PH_START,
    PH_INIT,
    PH_DEC,
    PH_TERM,
    PH_SUF,
    PH_RFILL,
    PH_CBF,
    PH_SIG,
    PH_LAST,
    PH_LVL,
    PH_ERR
  } phase_e;

  // Bypass sequences the suffix path decodes
  typedef enum logic [1:0] {
    SUF_LEVEL,
    SUF_UEG,
    SUF_BYPASS
  } suf_mode_e;

  // Request fields, with the residual context bases
  typedef struct packed {
    cabac_op_e op;
    cabac_ctx_t ctx0;
    cabac_ctx_t ctx1_if0;
    cabac_ctx_t ctx1_if1;
    logic two_if0;
    logic two_if1;
    logic cbf;
    logic cat3;
    logic cat5;
    logic field;
    logic [POS_W-1:0] last_pos;
    logic single;  // maxNumCoeff of 1
    logic map_two;  // maxNumCoeff above 2
    cabac_ctx_t sig_base;
    cabac_ctx_t last_base;
    cabac_ctx_t abs_base;
  } req_t;

  // Residual position and level state
  typedef struct packed {
    phase_e phase;
    logic [POS_W-1:0] pos;
    logic [3:0] prefix;
    logic [2:0] eq1;
    logic [2:0] gt1;
  } ctrl_t;

  // Contexts and options of one step
  typedef struct packed {
    cabac_ctx_t ctx0;
    cabac_ctx_t ctx1_if0;
    cabac_ctx_t ctx1_if1;
    logic two_if0;
    logic two_if1;
    logic fuse;
    logic same_if0;
    logic same_if1;
  } desc_t;

  // Updates of one step outcome
  typedef struct packed {
    logic en0;
    cabac_ctx_t ctx0;
    ctx_state_t value0;
    logic en1;
    cabac_ctx_t ctx1;
    ctx_state_t value1;
  } fwd_t;

  // Controller move of one step outcome
  typedef struct packed {
    ctrl_t ctrl;
    logic push;
    logic [POS_W-1:0] push_pos;
    logic emit;
    logic [15:0] emit_abs;
    logic pop;
    logic to_suffix;
  } move_t;

  // Prepared step
  typedef struct packed {
    desc_t desc;
    cabac_opt_t opt0;
    cabac_opt_t opt1_if0;
    cabac_opt_t opt1_if1;
  } step_t;

  // First position of a request: a decision, or a residual block at its coded_block_flag, its
  // first map position or its only coefficient. Only the op and the residual fields are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctrl_t start_ctrl(req_t r);
    ctrl_t result;
    result = '0;
    if (r.op == CABAC_DECISION) begin
      result.phase = PH_DEC;
    end else if (r.cbf) begin
      result.phase = PH_CBF;
    end else if (r.single) begin
      result.phase = PH_LVL;
    end else begin
      result.phase = PH_SIG;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // rangeTabLPS, H.264 Table 9-44, four quarters per state packed low to high
  localparam logic [31:0] RANGE_LPS[64] = '{
      32'hF0D0B080,
      32'hE3C5A780,
      32'hD8BB9E80,
      32'hCDB2967B,
      32'hC3A98E74,
      32'hB9A0876F,
      32'hAF988069,
      32'hA6907A64,
      32'h9E89745F,
      32'h96826E5A,
      32'h8E7B6855,
      32'h87756351,
      32'h806F5E4D,
      32'h7A695949,
      32'h74645545,
      32'h6E5F5042,
      32'h685A4C3E,
      32'h6356483B,
      32'h5E514538,
      32'h594D4135,
      32'h55493E33,
      32'h50453B30,
      32'h4C42382E,
      32'h483F352B,
      32'h453B3229,
      32'h41383027,
      32'h3E362D25,
      32'h3B332B23,
      32'h38302921,
      32'h352E2720,
      32'h322B251E,
      32'h3029231D,
      32'h2D27211B,
      32'h2B251F1A,
      32'h29231E18,
      32'h27211C17,
      32'h25201B16,
      32'h231E1A15,
      32'h211D1814,
      32'h1F1B1713,
      32'h1E1A1612,
      32'h1C191511,
      32'h1B171410,
      32'h1916130F,
      32'h1815120E,
      32'h1714110E,
      32'h1613100D,
      32'h15120F0C,
      32'h14110E0C,
      32'h13100E0B,
      32'h120F0D0B,
      32'h110F0C0A,
      32'h100E0C0A,
      32'h0F0D0B09,
      32'h0E0C0B09,
      32'h0E0C0A08,
      32'h0D0B0908,
      32'h0C0B0907,
      32'h0C0A0907,
      32'h0B0A0807,
      32'h0B090806,
      32'h0A090706,
      32'h09080706,
      32'h02020202
  };

  // transIdxLPS, H.264 Table 9-45
  localparam logic [5:0] TRANS_LPS[64] = '{
      6'd0,
      6'd0,
      6'd1,
      6'd2,
      6'd2,
      6'd4,
      6'd4,
      6'd5,
      6'd6,
      6'd7,
      6'd8,
      6'd9,
      6'd9,
      6'd11,
      6'd11,
      6'd12,
      6'd13,
      6'd13,
      6'd15,
      6'd15,
      6'd16,
      6'd16,
      6'd18,
      6'd18,
      6'd19,
      6'd19,
      6'd21,
      6'd21,
      6'd22,
      6'd22,
      6'd23,
      6'd24,
      6'd24,
      6'd25,
      6'd26,
      6'd26,
      6'd27,
      6'd27,
      6'd28,
      6'd29,
      6'd29,
      6'd30,
      6'd30,
      6'd30,
      6'd31,
      6'd32,
      6'd32,
      6'd33,
      6'd33,
      6'd33,
      6'd34,
      6'd34,
      6'd35,
      6'd35,
      6'd35,
      6'd36,
      6'd36,
      6'd36,
      6'd37,
      6'd37,
      6'd37,
      6'd38,
      6'd38,
      6'd63
  };

  // Significance map increments of 8x8 blocks, H.264 Table 9-43
  localparam logic [3:0] SIG8X8_FRAME[64] = '{
      4'd0,
      4'd1,
      4'd2,
      4'd3,
      4'd4,
      4'd5,
      4'd5,
      4'd4,
      4'd4,
      4'd3,
      4'd3,
      4'd4,
      4'd4,
      4'd4,
      4'd5,
      4'd5,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd3,
      4'd3,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd9,
      4'd10,
      4'd9,
      4'd8,
      4'd7,
      4'd7,
      4'd6,
      4'd11,
      4'd12,
      4'd13,
      4'd11,
      4'd6,
      4'd7,
      4'd8,
      4'd9,
      4'd14,
      4'd10,
      4'd9,
      4'd8,
      4'd6,
      4'd11,
      4'd12,
      4'd13,
      4'd11,
      4'd6,
      4'd9,
      4'd14,
      4'd10,
      4'd9,
      4'd11,
      4'd12,
      4'd13,
      4'd11,
      4'd14,
      4'd10,
      4'd12,
      4'd0
  };

  localparam logic [3:0] SIG8X8_FIELD[64] = '{
      4'd0,
      4'd1,
      4'd1,
      4'd2,
      4'd2,
      4'd3,
      4'd3,
      4'd4,
      4'd5,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd4,
      4'd5,
      4'd6,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd11,
      4'd12,
      4'd11,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd11,
      4'd12,
      4'd11,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd11,
      4'd12,
      4'd11,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd13,
      4'd13,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd8,
      4'd13,
      4'd13,
      4'd9,
      4'd9,
      4'd10,
      4'd10,
      4'd14,
      4'd14,
      4'd14,
      4'd14,
      4'd14,
      4'd0
  };

  localparam logic [3:0] LAST8X8[64] = '{
      4'd0,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd1,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd2,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd3,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd4,
      4'd5,
      4'd5,
      4'd5,
      4'd5,
      4'd6,
      4'd6,
      4'd6,
      4'd6,
      4'd7,
      4'd7,
      4'd7,
      4'd7,
      4'd8,
      4'd8,
      4'd8,
      4'd8
  };

  // State after a most probable symbol
  function automatic state_t trans_mps(state_t state);
    return (state >= 6'd62) ? state : state + 6'd1;
  endfunction

  // Context after one decoded bin
  function automatic ctx_state_t ctx_update(ctx_state_t ctx, logic bin);
    ctx_state_t next;
    if (bin == ctx.mps) begin
      next.state = trans_mps(ctx.state);
      next.mps   = ctx.mps;
    end else begin
      next.state = TRANS_LPS[ctx.state];
      next.mps   = (ctx.state == '0) ? !ctx.mps : ctx.mps;
    end
    return next;
  endfunction

  // Shift that brings an rLPS value back to at least 256
  function automatic logic [SHIFT_W-1:0] lps_shift(logic [RLPS_W-1:0] rlps);
    logic [SHIFT_W-1:0] shift;
    if (rlps[7]) shift = 3'd1;
    else if (rlps[6]) shift = 3'd2;
    else if (rlps[5]) shift = 3'd3;
    else if (rlps[4]) shift = 3'd4;
    else if (rlps[3]) shift = 3'd5;
    else if (rlps[2]) shift = 3'd6;
    else if (rlps[1] || rlps[0]) shift = 3'd7;
    else shift = 3'd0;
    return shift;
  endfunction

  // Prepare the probability of one context
  function automatic cabac_opt_t make_opt(ctx_state_t ctx);
    cabac_opt_t opt;
    logic [31:0] row;
    row = RANGE_LPS[ctx.state];
    opt.state = ctx.state;
    opt.prob.mps = ctx.mps;
    for (int q = 0; q < 4; q++) begin
      opt.prob.rlps[q]  = row[8*q+:8];
      opt.prob.shift[q] = lps_shift(row[8*q+:8]);
    end
    return opt;
  endfunction

endpackage
