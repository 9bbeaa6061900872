// CABAC syntax element sequencer
module ntv_mbsyn_cabac
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // Slice parameters for the engine
    input slice_type_e slice_type,
    input logic [1:0] init_idc,
    input qp_t slice_qp,
    input logic mono,
    input logic field_pic,

    // Element asked for by the macroblock layer or the residual sequencer
    input logic mb_start,
    input logic el_req,
    input el_kind_e el_kind,
    input cabac_nbr_t nbr,
    input logic dqp_prev,
    input logic [3:0] block_cat,
    input logic [1:0] cbf_inc,
    input logic [1:0] ref_inc,
    input logic [1:0] mvd_inc,
    input logic mvd_vertical,
    output logic el_done,
    output logic [16:0] el_code,
    output logic [3:0] el_bits,
    output logic el_error,

    // Coefficients of a residual block
    output logic coef_we,
    output logic [5:0] coef_scan,
    output logic signed [15:0] coef_level,

    ntv_cabac_if.mbsyn cabac
);

  typedef enum logic [2:0] {
    E_IDLE,
    E_INIT,
    E_REQ,
    E_WAIT,
    E_COEF
  } e_state_e;

  e_state_e state;
  el_kind_e kind;
  logic [6:0] bin_index;
  logic [15:0] hist;
  cabac_op_e op;
  cabac_ctx_t ctx;
  logic [6:0] coef_total;
  logic [3:0] cat;
  logic suffix;  // intra mb_type after a P or B prefix
  cabac_ctx_t suffix_base;
  logic [4:0] code_offset;
  logic mvd_y;
  logic [15:0] mvd_abs;
  cabac_ctx_t mvd_base;

  // Residual block categories
  function automatic logic [6:0] cat_max_coef(input logic [3:0] value);
    case (value)
      4'd0, 4'd2: return 7'd16;
      4'd1, 4'd4: return 7'd15;
      4'd3: return 7'd4;
      default: return 7'd64;
    endcase
  endfunction

  function automatic cabac_ctx_t cat_cbf_base(input logic [3:0] value);
    return CABAC_CTX_W'(10'd85 + 10'(value) * 10'd4);
  endfunction

  // Context of the first bin of an element
  cabac_ctx_t first_ctx;
  cabac_op_e first_op;
  logic [1:0] luma_inc;

  always_comb begin
    first_ctx = '0;
    first_op  = CABAC_DECISION;
    luma_inc  = {!(!nbr.top_avail || nbr.top.cbp[2]), !(!nbr.left_avail || nbr.left.cbp[1])};
    case (el_kind)
      EL_MB_TYPE_I:
      first_ctx = CABAC_CTX_W'(10'd3 + 10'(nbr.left_avail && !nbr.left.i_nxn) +
                               10'(nbr.top_avail && !nbr.top.i_nxn));
      EL_T8:
      first_ctx = CABAC_CTX_W'(10'd399 + 10'(nbr.left_avail && nbr.left.t8) +
                               10'(nbr.top_avail && nbr.top.t8));
      EL_PRED_MODE: first_ctx = CABAC_CTX_W'(10'd68);
      EL_CHROMA_MODE:
      first_ctx = CABAC_CTX_W'(10'd64 + 10'(nbr.left_avail && nbr.left.chroma_nz) +
                               10'(nbr.top_avail && nbr.top.chroma_nz));
      EL_CBP: first_ctx = CABAC_CTX_W'(10'd73 + 10'(luma_inc[0]) + 10'(luma_inc[1]) * 10'd2);
      EL_QP: first_ctx = CABAC_CTX_W'(10'd60 + 10'(dqp_prev));
      EL_END: first_op = CABAC_TERMINATE;
      EL_SKIP:
      first_ctx = CABAC_CTX_W'(((slice_type == SLICE_B) ? 10'd24 : 10'd11) +
                               10'(nbr.left_avail && !nbr.left.skip) +
                               10'(nbr.top_avail && !nbr.top.skip));
      EL_MB_TYPE_P: first_ctx = CABAC_CTX_W'(10'd14);
      EL_MB_TYPE_B:
      first_ctx = CABAC_CTX_W'(10'd27 + 10'(nbr.left_avail && !nbr.left.direct16) +
                               10'(nbr.top_avail && !nbr.top.direct16));
      EL_SUB_B: first_ctx = CABAC_CTX_W'(10'd36);
      EL_SUB_P: first_ctx = CABAC_CTX_W'(10'd21);
      EL_REF: first_ctx = CABAC_CTX_W'(10'd54 + 10'(ref_inc[0]) + 10'(ref_inc[1]) * 10'd2);
      EL_MVD: first_ctx = CABAC_CTX_W'((mvd_vertical ? 10'd47 : 10'd40) + 10'(mvd_inc));
      EL_BLOCK: begin
        first_ctx = cat_cbf_base(block_cat) + CABAC_CTX_W'(cbf_inc[0]) +
            CABAC_CTX_W'({cbf_inc[1], 1'b0});
        first_op = (block_cat == 4'd5) ? CABAC_RESIDUAL : CABAC_DECISION;
      end
      default: begin
      end
    endcase
  end

  // Outcome of a bin: the element ends, or the next bin's request
  logic bin;
  logic [15:0] hist_now;
  logic finish;
  logic [16:0] code;
  logic [3:0] bits;
  cabac_op_e next_op;
  cabac_ctx_t next_ctx;
  logic [1:0] i16_chroma;
  logic [1:0] i16_pred;
  logic [3:0] luma_bins;
  logic [1:0] chroma_inc;
  logic cond_a;
  logic cond_b;

  assign bin = cabac.rsp_bins[0];
  assign mvd_base = CABAC_CTX_W'(mvd_y ? 10'd47 : 10'd40);

  always_comb begin
    hist_now = hist;
    hist_now[bin_index[3:0]] = bin;
    finish = 1'b0;
    code = 17'(bin_index);
    bits = '0;
    next_op = CABAC_DECISION;
    next_ctx = '0;
    i16_chroma = hist_now[3] ? (2'd1 + 2'(hist_now[4])) : 2'd0;
    i16_pred = hist_now[3] ? {hist_now[5], hist_now[6]} : {hist_now[4], hist_now[5]};
    luma_bins = hist_now[3:0];
    cond_a = 1'b0;
    cond_b = 1'b0;
    chroma_inc = '0;
    case (kind)
      // I mb_type, alone in an I slice (offset 3) or after a P or B prefix (offset 17)
      EL_MB_TYPE_I: begin
        case (bin_index)
          7'd0: begin
            finish = !bin;
            code = 17'(code_offset);
            next_op = CABAC_TERMINATE;
          end
          7'd1: begin
            finish = bin;
            code = 17'(code_offset) + 17'd25;
            next_ctx = suffix ? (suffix_base + CABAC_CTX_W'(1)) : CABAC_CTX_W'(10'd6);
          end
          7'd2: next_ctx = suffix ? (suffix_base + CABAC_CTX_W'(2)) : CABAC_CTX_W'(10'd7);
          7'd3: begin
            if (suffix) begin
              next_ctx = suffix_base + CABAC_CTX_W'(bin ? 2 : 3);
            end else begin
              next_ctx = CABAC_CTX_W'(bin ? 10'd8 : 10'd9);
            end
          end
          7'd4: begin
            if (suffix) begin
              next_ctx = suffix_base + CABAC_CTX_W'(3);
            end else begin
              next_ctx = CABAC_CTX_W'(hist_now[3] ? 10'd9 : 10'd10);
            end
          end
          7'd5: begin
            finish   = !hist_now[3];
            next_ctx = suffix ? (suffix_base + CABAC_CTX_W'(3)) : CABAC_CTX_W'(10'd10);
          end
          default: finish = 1'b1;
        endcase
        if (bin_index >= 7'd5) begin
          code = 17'(code_offset) + 17'd1 + 17'(i16_pred) + 17'(i16_chroma) * 17'd4 +
              (hist_now[2] ? 17'd12 : 17'd0);
        end
      end

      // P mb_type prefix of Table 9-37; a 1 starts the intra suffix
      EL_MB_TYPE_P: begin
        case (bin_index)
          7'd0: begin
            next_ctx = CABAC_CTX_W'(bin ? 10'd17 : 10'd15);
          end
          7'd1: begin
            next_ctx = CABAC_CTX_W'(bin ? 10'd17 : 10'd16);
          end
          default: begin
            finish = 1'b1;
            if (hist_now[1]) begin
              code = bin ? 17'd1 : 17'd2;
            end else begin
              code = bin ? 17'd3 : 17'd0;
            end
          end
        endcase
      end

      // B mb_type of Table 9-37; bins 2 to 5 after a 1 in bin 1 form a 4-bit index
      EL_MB_TYPE_B: begin
        case (bin_index)
          7'd0: begin
            finish   = !bin;
            code     = '0;
            next_ctx = CABAC_CTX_W'(10'd30);
          end
          7'd1: begin
            next_ctx = CABAC_CTX_W'(bin ? 10'd31 : 10'd32);
          end
          7'd2: begin
            finish   = !hist_now[1];
            code     = 17'd1 + 17'(bin);
            next_ctx = CABAC_CTX_W'(10'd32);
          end
          7'd3, 7'd4: next_ctx = CABAC_CTX_W'(10'd32);
          7'd5: begin
            next_ctx = CABAC_CTX_W'(10'd32);
            if (!hist_now[2]) begin
              finish = 1'b1;
              code   = 17'({hist_now[2], hist_now[3], hist_now[4], hist_now[5]}) + 17'd3;
            end else if ({hist_now[3], hist_now[4], hist_now[5]} == 3'b110) begin
              finish = 1'b1;
              code   = 17'd11;
            end else if ({hist_now[3], hist_now[4], hist_now[5]} == 3'b111) begin
              finish = 1'b1;
              code   = 17'd22;
            end
          end
          default: begin
            finish = 1'b1;
            code   = 17'({hist_now[2], hist_now[3], hist_now[4], hist_now[5], hist_now[6]}) - 17'd4;
          end
        endcase
      end

      EL_SUB_B: begin
        next_ctx = CABAC_CTX_W'(10'd39);
        case (bin_index)
          7'd0: begin
            finish   = !bin;
            code     = '0;
            next_ctx = CABAC_CTX_W'(10'd37);
          end
          7'd1: begin
            next_ctx = CABAC_CTX_W'(bin ? 10'd38 : 10'd39);
          end
          7'd2: begin
            finish = !hist_now[1];
            code   = 17'd1 + 17'(bin);
          end
          7'd3: begin
          end
          7'd4: begin
            finish = !hist_now[2] || hist_now[3];
            if (!hist_now[2]) begin
              code = 17'd3 + 17'({hist_now[3], bin});
            end else begin
              code = 17'd11 + 17'(bin);
            end
          end
          default: begin
            finish = 1'b1;
            code   = 17'd7 + 17'({hist_now[4], bin});
          end
        endcase
      end

      EL_SUB_P: begin
        next_ctx = CABAC_CTX_W'(10'd22 + 10'(bin_index));
        finish   = ((bin_index == 7'd0) && bin) || ((bin_index == 7'd1) && !bin) || (bin_index == 7'd2);
        if (bin_index == 7'd0) begin
          code = '0;
        end else if (bin_index == 7'd1) begin
          code = 17'd1;
        end else begin
          code = bin ? 17'd2 : 17'd3;
        end
      end

      EL_SKIP: begin
        finish = 1'b1;
        code   = 17'(bin);
      end

      // Unary ref_idx
      EL_REF: begin
        next_ctx = CABAC_CTX_W'((bin_index == 7'd0) ? 10'd58 : 10'd59);
        finish   = !bin || (bin_index == 7'd31);
        code     = 17'(bin_index) + 17'(bin);
      end

      // mvd prefix, TU with cMax 9
      EL_MVD: begin
        case (bin_index)
          7'd0: next_ctx = mvd_base + CABAC_CTX_W'(3);
          7'd1: next_ctx = mvd_base + CABAC_CTX_W'(4);
          7'd2: next_ctx = mvd_base + CABAC_CTX_W'(5);
          default: next_ctx = mvd_base + CABAC_CTX_W'(6);
        endcase
        finish = (bin_index == 7'd0) && !bin;
        code = '0;
        next_op = (!bin || (bin_index == 7'd8)) ? (((bin_index == 7'd8) && bin) ? CABAC_UEG_SUFFIX :
            CABAC_BYPASS) : CABAC_DECISION;
      end

      EL_T8: begin
        finish = 1'b1;
        code   = 17'(bin);
      end

      // Flag, then three bins of rem_intra_pred_mode, low bit first
      EL_PRED_MODE: begin
        next_ctx = CABAC_CTX_W'(10'd69);
        finish   = ((bin_index == 7'd0) && bin) || (bin_index == 7'd3);
        bits     = (bin_index == 7'd0) ? 4'b1000 : {1'b0, hist_now[3:1]};
      end

      EL_CHROMA_MODE: begin
        next_ctx = CABAC_CTX_W'(10'd67);
        finish   = !bin || (bin_index == 7'd2);
        code     = 17'(bin_index) + 17'((bin_index == 7'd2) && bin);
      end

      // Four luma bins, then the chroma bins of coded_block_pattern
      EL_CBP: begin
        case (bin_index)
          7'd0: begin
            cond_a = !luma_bins[0];
            cond_b = !(!nbr.top_avail || nbr.top.cbp[3]);
          end
          7'd1: begin
            cond_a = !(!nbr.left_avail || nbr.left.cbp[3]);
            cond_b = !luma_bins[0];
          end
          7'd2: begin
            cond_a = !luma_bins[2];
            cond_b = !luma_bins[1];
          end
          default: begin
          end
        endcase
        if (bin_index <= 7'd2) begin
          next_ctx = CABAC_CTX_W'(10'd73 + 10'(cond_a) + 10'(cond_b) * 10'd2);
        end else if (bin_index == 7'd3) begin
          chroma_inc = {
            nbr.top_avail && (nbr.top.cbp[5:4] != 2'd0),
            nbr.left_avail && (nbr.left.cbp[5:4] != 2'd0)
          };
          next_ctx = CABAC_CTX_W'(10'd77 + 10'(chroma_inc[0]) + 10'(chroma_inc[1]) * 10'd2);
        end else begin
          chroma_inc = {nbr.top_avail && nbr.top.cbp[5], nbr.left_avail && nbr.left.cbp[5]};
          next_ctx   = CABAC_CTX_W'(10'd81 + 10'(chroma_inc[0]) + 10'(chroma_inc[1]) * 10'd2);
        end
        finish = ((bin_index == 7'd3) && mono) || ((bin_index == 7'd4) && !bin) ||
            (bin_index == 7'd5);
        code = {11'd0, (bin_index == 7'd5) ? (2'd1 + 2'(bin)) : 2'd0, luma_bins};
      end

      // Unary mb_qp_delta
      EL_QP: begin
        next_ctx = CABAC_CTX_W'((bin_index == 7'd0) ? 10'd62 : 10'd63);
        finish   = !bin || (bin_index == 7'd63);
        code     = 17'(bin_index) + 17'(bin);
      end

      EL_END: begin
        finish = 1'b1;
        code   = 17'(bin);
      end

      // coded_block_flag; a zero ends the block
      EL_BLOCK: begin
        finish  = !bin;
        code    = '0;
        next_op = CABAC_RESIDUAL;
      end

      default: finish = 1'b1;
    endcase
  end

  // Requests
  assign cabac.mb_start = mb_start;
  assign cabac.init_valid = (state == E_INIT);
  assign cabac.init_slice_type = slice_type;
  assign cabac.init_idc = init_idc;
  assign cabac.init_qp = slice_qp;
  assign cabac.init_engine_only = (kind == EL_REINIT);
  assign cabac.req_valid = (state == E_REQ);
  assign cabac.req_op = op;
  assign cabac.req_ctx0 = ctx;
  assign cabac.req_ctx1_if0 = ctx;
  assign cabac.req_ctx1_if1 = ctx;
  assign cabac.req_two_if0 = 1'b0;
  assign cabac.req_two_if1 = 1'b0;
  assign cabac.req_count = (op == CABAC_UEG_SUFFIX) ? 5'd3 : 5'd1;
  assign cabac.req_block_cat = cat;
  assign cabac.req_max_coef = cat_max_coef(cat);
  assign cabac.req_field = field_pic;
  assign cabac.coef_ready = (state == E_COEF);

  // Coefficients at their scan index; AC blocks start at position 1
  assign coef_we = cabac.coef_valid && (state == E_COEF);
  assign coef_scan = cabac.coef_index + 6'(((cat == 4'd1) || (cat == 4'd4)) ? 1 : 0);
  assign coef_level = cabac.coef_level;

  // An error of the previous slice stays set until the init
  assign el_error = cabac.err && (state != E_INIT) && !(el_req && (el_kind inside {EL_INIT, EL_REINIT}));

  always_comb begin
    el_done = 1'b0;
    el_code = code;
    el_bits = bits;
    case (state)
      E_INIT: el_done = cabac.init_ready;
      E_WAIT: begin
        if ((kind == EL_MVD) && (op == CABAC_BYPASS)) begin
          // Sign of a nonzero mvd, mapped like se(v)
          el_done = cabac.rsp_valid;
          el_code = bin ? {mvd_abs, 1'b0} : ({mvd_abs, 1'b0} - 17'd1);
        end else begin
          el_done = cabac.rsp_valid && finish && (op != CABAC_UEG_SUFFIX);
        end
      end
      E_COEF: begin
        el_done = cabac.coef_valid && cabac.coef_last;
        el_code = 17'(coef_total) + 17'd1;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= E_IDLE;
      kind <= EL_END;
      bin_index <= '0;
      hist <= '0;
      op <= CABAC_DECISION;
      ctx <= '0;
      coef_total <= '0;
      cat <= '0;
      suffix <= 1'b0;
      suffix_base <= '0;
      code_offset <= '0;
      mvd_y <= 1'b0;
      mvd_abs <= '0;
    end else if (cancel || (cabac.err && (state != E_IDLE) && (state != E_INIT))) begin
      state <= E_IDLE;
    end else begin
      case (state)
        E_IDLE: begin
          if (el_req) begin
            kind <= el_kind;
            suffix <= 1'b0;
            suffix_base <= '0;
            code_offset <= '0;
            mvd_y <= mvd_vertical;
            mvd_abs <= '0;
            bin_index <= '0;
            hist <= '0;
            op <= first_op;
            ctx <= first_ctx;
            cat <= block_cat;
            coef_total <= '0;
            state <= ((el_kind == EL_INIT) || (el_kind == EL_REINIT)) ? E_INIT : E_REQ;
          end
        end

        E_INIT: begin
          if (cabac.init_ready) begin
            state <= E_IDLE;
          end
        end

        E_REQ: begin
          if (cabac.req_ready) begin
            state <= (op == CABAC_RESIDUAL) ? E_COEF : E_WAIT;
          end
        end

        E_WAIT: begin
          if (cabac.rsp_valid) begin
            hist <= hist_now;
            bin_index <= bin_index + 7'd1;
            op <= next_op;
            ctx <= next_ctx;
            state <= finish ? E_IDLE : E_REQ;
            // Intra prefix of a P or B mb_type
            if ((kind == EL_MB_TYPE_P) && (bin_index == 7'd0) && bin) begin
              kind <= EL_MB_TYPE_I;
              suffix <= 1'b1;
              suffix_base <= CABAC_CTX_W'(10'd17);
              code_offset <= 5'd5;
              bin_index <= '0;
              hist <= '0;
            end
            if ((kind == EL_MB_TYPE_B) && (bin_index == 7'd5) && hist_now[2] &&
                ({hist_now[3], hist_now[4], hist_now[5]} == 3'b101)) begin
              kind <= EL_MB_TYPE_I;
              suffix <= 1'b1;
              suffix_base <= CABAC_CTX_W'(10'd32);
              code_offset <= 5'd23;
              bin_index <= '0;
              hist <= '0;
              ctx <= CABAC_CTX_W'(10'd32);
            end
            // mvd: count prefix ones, add the suffix, then read the sign
            if (kind == EL_MVD) begin
              if (op == CABAC_DECISION) begin
                mvd_abs <= mvd_abs + 16'(bin);
              end else if (op == CABAC_UEG_SUFFIX) begin
                mvd_abs <= mvd_abs + cabac.rsp_value;
                op <= CABAC_BYPASS;
              end
              if (op == CABAC_BYPASS) begin
                state <= E_IDLE;
              end else if (op == CABAC_UEG_SUFFIX) begin
                state <= E_REQ;
              end else if (!bin && (bin_index == 7'd0)) begin
                state <= E_IDLE;
              end
            end
          end
        end

        E_COEF: begin
          if (cabac.coef_valid) begin
            coef_total <= coef_total + 7'd1;
            if (cabac.coef_last) begin
              state <= E_IDLE;
            end
          end
        end

        default: state <= E_IDLE;
      endcase
    end
  end

  logic unused;
  assign unused = ^cabac.rsp_bins[15:1] ^ (^cabac.rsp_count) ^ (^cabac.rsp_value);

endmodule
