// Syntax element decode and checks
module ntv_mbsyn_field
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input m_state_e state,

    // Bit window
    input logic [WIN_BITS-1:0] window,
    input logic [WIN_COUNT_W-1:0] avail,
    input logic ended,
    input logic [2:0] byte_phase,
    output logic bits_ok,

    // Element decoded by the CABAC engine instead of the window
    input logic cabac,
    input logic [16:0] cabac_code,
    input logic cabac_error,
    output logic [16:0] eg_code,
    output logic signed [15:0] mvd_value,

    // Slice and macroblock state
    input slice_type_e slice_type,
    input logic mono,
    input logic [MB_ADDR_W:0] pic_size,
    input mb_addr_t mb_addr,
    input qp_t qp,
    input logic type_bad,
    input logic [4:0] step,
    input logic [2:0] part_count,
    input logic walk_uses,
    input logic [5:0] walk_refs,
    input logic walk_ref_present,
    input logic pcm_zero,
    input logic resid_error,
    input logic watchdog_expired,

    // Outcome of the step
    output logic [USE_W-1:0] own_consume,
    output logic fail,
    output logic value_bad,
    output qp_t qp_next
);

  // Exp-Golomb code at the window head; longer codes than 33 bits are out of range
  localparam int unsigned EG_MAX_ZEROS = 16;

  logic [4:0] eg_zeros;
  logic eg_valid;
  logic eg_past_end;
  logic [5:0] eg_length;
  logic signed [17:0] eg_signed;

  assign mvd_value = 16'(eg_signed);

  // mvd outside the range of H.264 7.4.5.1
  logic mvd_bad;

  assign mvd_bad = (int'(eg_signed) < MVD_MIN) || (int'(eg_signed) > MVD_MAX);

  assign bits_ok = (avail >= WIN_COUNT_W'(STEP_BITS)) || ended;

  // Alignment bits up to the byte boundary: zeros before I_PCM samples, ones before CABAC data
  logic [7:0] align_mask;
  logic [7:0] align_bits;
  logic align_bad;

  assign align_mask = 8'hFF << byte_phase;
  assign align_bits = window[WIN_BITS-1-:8] & align_mask;
  assign align_bad  = (state == M_PCM_ALIGN) ? (align_bits != 8'h00) : (align_bits != align_mask);

  always_comb begin
    eg_zeros = 5'd31;
    for (int bit_index = EG_MAX_ZEROS; bit_index >= 0; bit_index--) begin
      if (window[WIN_BITS-1-bit_index]) begin
        eg_zeros = 5'(bit_index);
      end
    end
    eg_valid = (eg_zeros <= 5'(EG_MAX_ZEROS));
    eg_length = {eg_zeros, 1'b1};
    eg_code = cabac ? cabac_code : 17'((window[WIN_BITS-1-:33] >> (6'd32 - eg_length + 6'd1)) - 33'd1);
    eg_signed = eg_code[0] ? $signed({1'b0, 17'((eg_code + 17'd1) >> 1)}) :
        -$signed({1'b0, 17'(eg_code >> 1)});
    eg_past_end = !eg_valid || (ended && (WIN_COUNT_W'(eg_length) > avail));
  end

  // Bits taken this cycle
  always_comb begin
    own_consume = '0;
    fail = 1'b0;
    if (cabac) begin
      fail = cabac_error;
    end else begin
      case (state)
        M_SKIP_RUN, M_MB_TYPE, M_CHROMA_MODE, M_SUB_TYPE, M_CBP, M_QP: begin
          if (bits_ok) begin
            fail = eg_past_end;
            own_consume = eg_past_end ? '0 : eg_length;
          end
        end
        M_REF: begin
          if (bits_ok && walk_ref_present && (step < 5'(part_count))) begin
            if (walk_refs == 6'd2) begin
              fail = ended && (avail == '0);
              own_consume = fail ? '0 : USE_W'(1);
            end else begin
              fail = eg_past_end;
              own_consume = eg_past_end ? '0 : eg_length;
            end
          end
        end
        M_MVD: begin
          if (bits_ok && walk_uses && (step < 5'(part_count))) begin
            fail = eg_past_end || mvd_bad;
            own_consume = fail ? '0 : eg_length;
          end
        end
        M_T8_INTRA, M_T8_INTER, M_FIELD: begin
          if (bits_ok) begin
            fail = ended && (avail == '0);
            own_consume = fail ? '0 : USE_W'(1);
          end
        end
        M_PRED_MODE: begin
          if (bits_ok) begin
            fail = ended && (WIN_COUNT_W'(window[WIN_BITS-1] ? 1 : 4) > avail);
            own_consume = fail ? '0 : (window[WIN_BITS-1] ? USE_W'(1) : USE_W'(4));
          end
        end
        M_PCM_ALIGN, M_CABAC_ALIGN: begin
          if (bits_ok) begin
            fail = (ended && (WIN_COUNT_W'(4'd8 - 4'(byte_phase)) > avail) || align_bad) &&
                (byte_phase != 3'd0);
            own_consume = (fail || (byte_phase == 3'd0)) ? '0 : USE_W'(4'd8 - 4'(byte_phase));
          end
        end
        M_PCM: begin
          if (!pcm_zero) begin
            if (avail >= WIN_COUNT_W'(32)) begin
              own_consume = USE_W'(32);
            end else if (ended) begin
              fail = 1'b1;
            end
          end
        end
        M_RESID: begin
          fail = resid_error;
        end
        default: begin
        end
      endcase
    end
    if ((state != M_IDLE) && (state != M_ERROR) && (state != M_LOCATE) && watchdog_expired) begin
      fail = 1'b1;
    end
  end

  // Range checks on decoded values, and QPY after mb_qp_delta wrapped into 0-51
  logic signed [7:0] qp_sum;

  always_comb begin
    value_bad = 1'b0;
    qp_sum = 8'(qp) + 8'(eg_signed);
    case (state)
      M_SKIP_RUN: value_bad = ({1'b0, mb_addr} + 17'(eg_code) > pic_size);
      M_MB_TYPE: value_bad = type_bad;
      M_CHROMA_MODE: value_bad = (eg_code > 17'd3);
      M_SUB_TYPE: value_bad = (eg_code > ((slice_type == SLICE_B) ? 17'd12 : 17'd3));
      M_REF: value_bad = (cabac || (walk_refs != 6'd2)) && (eg_code >= 17'(walk_refs));
      M_CBP: value_bad = (eg_code > (mono ? 17'd15 : 17'd47));
      M_QP: value_bad = (eg_signed < -18'sd26) || (eg_signed > 18'sd25);
      // The CAVLC path checks the mvd range as it reads the code, the CABAC path here
      M_MVD: value_bad = cabac && mvd_bad;
      default: value_bad = 1'b0;
    endcase
    if (qp_sum < 0) begin
      qp_next = qp_t'(qp_sum + 8'sd52);
    end else if (qp_sum > 8'sd51) begin
      qp_next = qp_t'(qp_sum - 8'sd52);
    end else begin
      qp_next = qp_t'(qp_sum);
    end
  end

endmodule
