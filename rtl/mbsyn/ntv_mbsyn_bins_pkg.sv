// CABAC binarizations of the macroblock layer
package ntv_mbsyn_bins_pkg;
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;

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

  // Position of the first bin of an element
  function automatic seq_t first_position(
      input el_kind_e kind, input cabac_nbr_t nbr_in, input slice_type_e slice_type_in,
      input logic [1:0] field_inc_in, input logic dqp_prev_in, input logic [3:0] block_cat_in,
      input logic [1:0] cbf_inc_in, input logic [1:0] ref_inc_in, input logic [1:0] mvd_inc_in,
      input logic mvd_vertical_in);
    seq_t result;
    logic [1:0] luma_inc;
    result = '0;
    result.kind = kind;
    result.mvd_y = mvd_vertical_in;
    result.op = CABAC_DECISION;
    luma_inc = {
      !(!nbr_in.top_avail || nbr_in.top.cbp[2]), !(!nbr_in.left_avail || nbr_in.left.cbp[1])
    };
    case (kind)
      EL_MB_TYPE_I:
      result.ctx = CABAC_CTX_W'(10'd3 + 10'(nbr_in.left_avail && !nbr_in.left.i_nxn) +
                                10'(nbr_in.top_avail && !nbr_in.top.i_nxn));
      EL_T8:
      result.ctx = CABAC_CTX_W'(10'd399 + 10'(nbr_in.left_avail && nbr_in.left.t8) +
                                10'(nbr_in.top_avail && nbr_in.top.t8));
      EL_PRED_MODE: result.ctx = CABAC_CTX_W'(10'd68);
      EL_CHROMA_MODE:
      result.ctx = CABAC_CTX_W'(10'd64 + 10'(nbr_in.left_avail && nbr_in.left.chroma_nz) +
                                10'(nbr_in.top_avail && nbr_in.top.chroma_nz));
      EL_CBP: result.ctx = CABAC_CTX_W'(10'd73 + 10'(luma_inc[0]) + 10'(luma_inc[1]) * 10'd2);
      EL_QP: result.ctx = CABAC_CTX_W'(10'd60 + 10'(dqp_prev_in));
      EL_END: result.op = CABAC_TERMINATE;
      EL_SKIP:
      result.ctx = CABAC_CTX_W'(((slice_type_in == SLICE_B) ? 10'd24 : 10'd11) +
                                10'(nbr_in.left_avail && !nbr_in.left.skip) +
                                10'(nbr_in.top_avail && !nbr_in.top.skip));
      EL_FIELD: result.ctx = CABAC_CTX_W'(10'd70 + 10'(field_inc_in));
      EL_MB_TYPE_P: result.ctx = CABAC_CTX_W'(10'd14);
      EL_MB_TYPE_B:
      result.ctx = CABAC_CTX_W'(10'd27 + 10'(nbr_in.left_avail && !nbr_in.left.direct16) +
                                10'(nbr_in.top_avail && !nbr_in.top.direct16));
      EL_SUB_B: result.ctx = CABAC_CTX_W'(10'd36);
      EL_SUB_P: result.ctx = CABAC_CTX_W'(10'd21);
      EL_REF: result.ctx = CABAC_CTX_W'(10'd54 + 10'(ref_inc_in[0]) + 10'(ref_inc_in[1]) * 10'd2);
      EL_MVD: result.ctx = CABAC_CTX_W'((mvd_vertical_in ? 10'd47 : 10'd40) + 10'(mvd_inc_in));
      // One RESIDUAL request, which decodes coded_block_flag first unless it is inferred
      EL_BLOCK: begin
        result.ctx = cat_cbf_base(block_cat_in) + CABAC_CTX_W'(cbf_inc_in[0]) +
            CABAC_CTX_W'({cbf_inc_in[1], 1'b0});
        result.cat = block_cat_in;
        result.op = CABAC_RESIDUAL;
      end
      default: begin
      end
    endcase
    return result;
  endfunction

  // Outcome of one bin: the element ends, or the position of the next bin
  function automatic seq_adv_t advance(input seq_t pos, input logic bin, input cabac_nbr_t nbr_in,
                                       input logic mono_in);
    seq_adv_t result;
    logic [15:0] hist_now;
    logic [1:0] i16_chroma;
    logic [1:0] i16_pred;
    logic [3:0] luma_bins;
    logic [1:0] chroma_inc;
    logic cond_a;
    logic cond_b;
    logic [6:0] index;
    cabac_ctx_t base;

    index = pos.bin_index;
    hist_now = pos.hist;
    hist_now[index[3:0]] = bin;
    result = '0;
    result.next = pos;
    result.next.hist = hist_now;
    result.next.bin_index = index + 7'd1;
    result.next.op = CABAC_DECISION;
    result.next.ctx = '0;
    result.code = 17'(index);
    i16_chroma = hist_now[3] ? (2'd1 + 2'(hist_now[4])) : 2'd0;
    i16_pred = hist_now[3] ? {hist_now[5], hist_now[6]} : {hist_now[4], hist_now[5]};
    luma_bins = hist_now[3:0];
    cond_a = 1'b0;
    cond_b = 1'b0;
    chroma_inc = '0;
    base = pos.suffix_base;
    case (pos.kind)
      // I mb_type, alone in an I slice (offset 3) or after a P or B prefix (offset 17)
      EL_MB_TYPE_I: begin
        case (index)
          7'd0: begin
            result.finish = !bin;
            result.code = 17'(pos.code_offset);
            result.next.op = CABAC_TERMINATE;
          end
          7'd1: begin
            result.finish = bin;
            result.code = 17'(pos.code_offset) + 17'd25;
            result.next.ctx = pos.suffix ? (base + CABAC_CTX_W'(1)) : CABAC_CTX_W'(10'd6);
          end
          7'd2: result.next.ctx = pos.suffix ? (base + CABAC_CTX_W'(2)) : CABAC_CTX_W'(10'd7);
          7'd3: begin
            if (pos.suffix) begin
              result.next.ctx = base + CABAC_CTX_W'(bin ? 2 : 3);
            end else begin
              result.next.ctx = CABAC_CTX_W'(bin ? 10'd8 : 10'd9);
            end
          end
          7'd4: begin
            if (pos.suffix) begin
              result.next.ctx = base + CABAC_CTX_W'(3);
            end else begin
              result.next.ctx = CABAC_CTX_W'(hist_now[3] ? 10'd9 : 10'd10);
            end
          end
          7'd5: begin
            result.finish   = !hist_now[3];
            result.next.ctx = pos.suffix ? (base + CABAC_CTX_W'(3)) : CABAC_CTX_W'(10'd10);
          end
          default: result.finish = 1'b1;
        endcase
        if (index >= 7'd5) begin
          result.code = 17'(pos.code_offset) + 17'd1 + 17'(i16_pred) + 17'(i16_chroma) * 17'd4 +
              (hist_now[2] ? 17'd12 : 17'd0);
        end
      end

      // P mb_type prefix of Table 9-37; a 1 starts the intra suffix
      EL_MB_TYPE_P: begin
        case (index)
          7'd0: begin
            result.next.ctx = CABAC_CTX_W'(bin ? 10'd17 : 10'd15);
            if (bin) begin
              result.next.kind = EL_MB_TYPE_I;
              result.next.suffix = 1'b1;
              result.next.suffix_base = CABAC_CTX_W'(10'd17);
              result.next.code_offset = 5'd5;
              result.next.bin_index = '0;
              result.next.hist = '0;
            end
          end
          7'd1: result.next.ctx = CABAC_CTX_W'(bin ? 10'd17 : 10'd16);
          default: begin
            result.finish = 1'b1;
            if (hist_now[1]) begin
              result.code = bin ? 17'd1 : 17'd2;
            end else begin
              result.code = bin ? 17'd3 : 17'd0;
            end
          end
        endcase
      end

      // B mb_type of Table 9-37; bins 2 to 5 after a 1 in bin 1 form a 4-bit index
      EL_MB_TYPE_B: begin
        case (index)
          7'd0: begin
            result.finish = !bin;
            result.code = '0;
            result.next.ctx = CABAC_CTX_W'(10'd30);
          end
          7'd1: result.next.ctx = CABAC_CTX_W'(bin ? 10'd31 : 10'd32);
          7'd2: begin
            result.finish = !hist_now[1];
            result.code = 17'd1 + 17'(bin);
            result.next.ctx = CABAC_CTX_W'(10'd32);
          end
          7'd3, 7'd4: result.next.ctx = CABAC_CTX_W'(10'd32);
          7'd5: begin
            result.next.ctx = CABAC_CTX_W'(10'd32);
            if (!hist_now[2]) begin
              result.finish = 1'b1;
              result.code   = 17'({hist_now[2], hist_now[3], hist_now[4], hist_now[5]}) + 17'd3;
            end else if ({hist_now[3], hist_now[4], hist_now[5]} == 3'b110) begin
              result.finish = 1'b1;
              result.code   = 17'd11;
            end else if ({hist_now[3], hist_now[4], hist_now[5]} == 3'b111) begin
              result.finish = 1'b1;
              result.code   = 17'd22;
            end else if ({hist_now[3], hist_now[4], hist_now[5]} == 3'b101) begin
              result.next.kind = EL_MB_TYPE_I;
              result.next.suffix = 1'b1;
              result.next.suffix_base = CABAC_CTX_W'(10'd32);
              result.next.code_offset = 5'd23;
              result.next.bin_index = '0;
              result.next.hist = '0;
            end
          end
          default: begin
            result.finish = 1'b1;
            result.code = 17'({hist_now[2], hist_now[3], hist_now[4], hist_now[5], hist_now[6]}) -
                17'd4;
          end
        endcase
      end

      EL_SUB_B: begin
        result.next.ctx = CABAC_CTX_W'(10'd39);
        case (index)
          7'd0: begin
            result.finish = !bin;
            result.code = '0;
            result.next.ctx = CABAC_CTX_W'(10'd37);
          end
          7'd1: result.next.ctx = CABAC_CTX_W'(bin ? 10'd38 : 10'd39);
          7'd2: begin
            result.finish = !hist_now[1];
            result.code   = 17'd1 + 17'(bin);
          end
          7'd3: begin
          end
          7'd4: begin
            result.finish = !hist_now[2] || hist_now[3];
            if (!hist_now[2]) begin
              result.code = 17'd3 + 17'({hist_now[3], bin});
            end else begin
              result.code = 17'd11 + 17'(bin);
            end
          end
          default: begin
            result.finish = 1'b1;
            result.code   = 17'd7 + 17'({hist_now[4], bin});
          end
        endcase
      end

      EL_SUB_P: begin
        result.next.ctx = CABAC_CTX_W'(10'd22 + 10'(index));
        result.finish   = ((index == 7'd0) && bin) || ((index == 7'd1) && !bin) || (index == 7'd2);
        if (index == 7'd0) begin
          result.code = '0;
        end else if (index == 7'd1) begin
          result.code = 17'd1;
        end else begin
          result.code = bin ? 17'd2 : 17'd3;
        end
      end

      EL_SKIP, EL_T8, EL_END, EL_FIELD: begin
        result.finish = 1'b1;
        result.code   = 17'(bin);
      end

      // Unary ref_idx
      EL_REF: begin
        result.next.ctx = CABAC_CTX_W'((index == 7'd0) ? 10'd58 : 10'd59);
        result.finish = !bin || (index == 7'd31);
        result.code = 17'(index) + 17'(bin);
      end

      // mvd prefix, TU with cMax 9, then the suffix and the sign in bypass bins
      EL_MVD: begin
        base = CABAC_CTX_W'(pos.mvd_y ? 10'd47 : 10'd40);
        case (index)
          7'd0: result.next.ctx = base + CABAC_CTX_W'(3);
          7'd1: result.next.ctx = base + CABAC_CTX_W'(4);
          7'd2: result.next.ctx = base + CABAC_CTX_W'(5);
          default: result.next.ctx = base + CABAC_CTX_W'(6);
        endcase
        result.finish = (index == 7'd0) && !bin;
        result.code = '0;
        result.next.mvd_abs = pos.mvd_abs + 16'(bin);
        if (!bin) begin
          result.next.op = CABAC_BYPASS;
        end else if (index == 7'd8) begin
          result.next.op = CABAC_UEG_SUFFIX;
        end
      end

      // Flag, then three bins of rem_intra_pred_mode, low bit first
      EL_PRED_MODE: begin
        result.next.ctx = CABAC_CTX_W'(10'd69);
        result.finish = ((index == 7'd0) && bin) || (index == 7'd3);
        result.bits = (index == 7'd0) ? 4'b1000 : {1'b0, hist_now[3:1]};
      end

      EL_CHROMA_MODE: begin
        result.next.ctx = CABAC_CTX_W'(10'd67);
        result.finish = !bin || (index == 7'd2);
        result.code = 17'(index) + 17'((index == 7'd2) && bin);
      end

      // Four luma bins, then the chroma bins of coded_block_pattern
      EL_CBP: begin
        case (index)
          7'd0: begin
            cond_a = !luma_bins[0];
            cond_b = !(!nbr_in.top_avail || nbr_in.top.cbp[3]);
          end
          7'd1: begin
            cond_a = !(!nbr_in.left_avail || nbr_in.left.cbp[3]);
            cond_b = !luma_bins[0];
          end
          7'd2: begin
            cond_a = !luma_bins[2];
            cond_b = !luma_bins[1];
          end
          default: begin
          end
        endcase
        if (index <= 7'd2) begin
          result.next.ctx = CABAC_CTX_W'(10'd73 + 10'(cond_a) + 10'(cond_b) * 10'd2);
        end else if (index == 7'd3) begin
          chroma_inc = {
            nbr_in.top_avail && (nbr_in.top.cbp[5:4] != 2'd0),
            nbr_in.left_avail && (nbr_in.left.cbp[5:4] != 2'd0)
          };
          result.next.ctx = CABAC_CTX_W'(10'd77 + 10'(chroma_inc[0]) + 10'(chroma_inc[1]) * 10'd2);
        end else begin
          chroma_inc = {
            nbr_in.top_avail && nbr_in.top.cbp[5], nbr_in.left_avail && nbr_in.left.cbp[5]
          };
          result.next.ctx = CABAC_CTX_W'(10'd81 + 10'(chroma_inc[0]) + 10'(chroma_inc[1]) * 10'd2);
        end
        result.finish = ((index == 7'd3) && mono_in) || ((index == 7'd4) && !bin) ||
            (index == 7'd5);
        result.code = {11'd0, (index == 7'd5) ? (2'd1 + 2'(bin)) : 2'd0, luma_bins};
      end

      // Unary mb_qp_delta
      EL_QP: begin
        result.next.ctx = CABAC_CTX_W'((index == 7'd0) ? 10'd62 : 10'd63);
        result.finish = !bin || (index == 7'd63);
        result.code = 17'(index) + 17'(bin);
      end

      default: result.finish = 1'b1;
    endcase

    // Class of the value, which picks the element that follows
    case (pos.kind)
      EL_MB_TYPE_I: begin
        result.follow_sel  = (index == 7'd0) ? 2'd0 : 2'd1;
        result.follow_none = (index == 7'd1) && bin;
      end
      EL_MB_TYPE_P: begin
        result.follow_sel  = 2'd2;
        result.follow_none = (result.code != 17'd3);
      end
      EL_MB_TYPE_B: begin
        result.follow_sel  = (result.code == 17'd0) ? 2'd2 : 2'd3;
        result.follow_none = (result.code != 17'd0) && (result.code != 17'd22);
      end
      EL_SKIP: result.follow_none = bin;
      EL_CBP: begin
        result.follow_sel  = (result.code[3:0] != 4'd0) ? 2'd0 : 2'd1;
        result.follow_none = (result.code[5:0] == 6'd0);
      end
      default: begin
      end
    endcase
    return result;
  endfunction

  // Request for a position: the second bin is taken whenever the first leaves the element open
  // at another decision
  function automatic seq_req_t request(input seq_t pos, input cabac_nbr_t nbr_in,
                                       input logic mono_in);
    seq_req_t result;
    // Only the context and the end of the element are used from each outcome
    /* verilator lint_off UNUSEDSIGNAL */
    seq_adv_t after0;
    seq_adv_t after1;
    /* verilator lint_on UNUSEDSIGNAL */
    after0 = advance(pos, 1'b0, nbr_in, mono_in);
    after1 = advance(pos, 1'b1, nbr_in, mono_in);
    result.op = pos.op;
    result.ctx0 = pos.ctx;
    result.ctx1_if0 = after0.next.ctx;
    result.ctx1_if1 = after1.next.ctx;
    result.two_if0 = (pos.op == CABAC_DECISION) && !after0.finish &&
        (after0.next.op == CABAC_DECISION);
    result.two_if1 = (pos.op == CABAC_DECISION) && !after1.finish &&
        (after1.next.op == CABAC_DECISION);
    result.cat = pos.cat;

    // A RESIDUAL request with two_if1 starts with coded_block_flag at ctx0
    if (pos.op == CABAC_RESIDUAL) begin
      result.two_if1 = (pos.cat != 4'd5);
    end

    // Take the next mode's flag after a flag of 1
    if ((pos.kind == EL_PRED_MODE) && (pos.bin_index == 7'd0) && pos.suffix &&
        (pos.op == CABAC_DECISION)) begin
      result.ctx1_if1 = CABAC_CTX_W'(10'd68);
      result.two_if1  = 1'b1;
    end
    return result;
  endfunction

endpackage
