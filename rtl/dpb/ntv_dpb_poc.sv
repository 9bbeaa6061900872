// Picture order count
module ntv_dpb_poc
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input slice_ctl_t sl,
    input ctx_state_t cs,
    output logic poc_offset_req,
    output logic [7:0] poc_offset_index,
    input logic signed [31:0] poc_offset,
    output logic done,
    output poc_t poc_top,
    output poc_t poc_bottom,
    output logic [31:0] poc_msb,
    output logic [31:0] frame_num_offset
);

  typedef enum logic [2:0] {
    P_IDLE,
    P_COUNT,
    P_DIV,
    P_SUM,
    P_FINISH,
    P_DONE
  } state_e;

  state_e state;
  logic [31:0] abs_frame_num;
  logic [31:0] div_dividend;
  logic [31:0] div_remainder;
  logic [31:0] div_quotient;
  logic [5:0] div_step;
  logic [7:0] offset_index;
  logic offset_pending;
  logic [7:0] offset_pending_index;
  logic signed [31:0] offset_sum_all;
  logic signed [31:0] offset_sum_part;

  // Previous picture of the context, taken at the start
  logic [31:0] prev_msb;
  logic [15:0] prev_lsb;
  logic [15:0] prev_frame_num;
  logic [31:0] prev_offset;

  // Types 0 and 2 (H.264 8.2.1.1 and 8.2.1.3)
  logic [31:0] max_poc_lsb;
  logic [31:0] msb_new;
  logic [31:0] offset_new;
  poc_t top_new;
  poc_t bottom_new;

  assign max_poc_lsb = 32'd1 << sl.seq.log2_max_poc_lsb;

  always_comb begin
    logic [31:0] lsb;
    logic [31:0] temp;
    lsb = 32'(sl.poc_lsb);
    if ((lsb < 32'(prev_lsb)) && ((32'(prev_lsb) - lsb) >= (max_poc_lsb >> 1))) begin
      msb_new = prev_msb + max_poc_lsb;
    end else if ((lsb > 32'(prev_lsb)) && ((lsb - 32'(prev_lsb)) > (max_poc_lsb >> 1))) begin
      msb_new = prev_msb - max_poc_lsb;
    end else begin
      msb_new = prev_msb;
    end

    if (sl.idr) begin
      offset_new = '0;
    end else if (prev_frame_num > sl.frame_num) begin
      offset_new = prev_offset + 32'(17'd1 << sl.seq.log2_max_frame_num);
    end else begin
      offset_new = prev_offset;
    end

    if (sl.idr) begin
      temp = '0;
    end else if (sl.nal_ref_idc == 2'd0) begin
      temp = ((offset_new + 32'(sl.frame_num)) << 1) - 32'd1;
    end else begin
      temp = (offset_new + 32'(sl.frame_num)) << 1;
    end

    if (sl.seq.poc_type == 2'd0) begin
      top_new = msb_new + lsb;
      bottom_new = sl.field_pic ? top_new : top_new + sl.delta_poc_bottom;
    end else begin
      top_new = temp;
      bottom_new = temp;
    end
  end

  // Type 1 (H.264 8.2.1.2): (absFrameNum - 1) is divided by the cycle length one bit a cycle
  logic [31:0] cycle_length;
  logic [31:0] trial;
  assign cycle_length = 32'(sl.seq.num_ref_frames_in_poc_cycle);
  assign trial = {div_remainder[30:0], div_dividend[31]};
  assign poc_offset_req = (state == P_SUM) && (offset_index < sl.seq.num_ref_frames_in_poc_cycle);
  assign poc_offset_index = offset_index;

  logic signed [31:0] expected;
  always_comb begin
    expected = (abs_frame_num == '0) ? '0 :
        32'($signed(div_quotient) * offset_sum_all) + offset_sum_part;
    if (sl.nal_ref_idc == 2'd0) begin
      expected = expected + sl.seq.offset_for_non_ref_pic;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= P_IDLE;
      div_step <= '0;
      offset_index <= '0;
      offset_pending <= 1'b0;
    end else begin
      case (state)
        P_IDLE: begin
          // Take the context state a cycle ahead of the sums, because the context select is deep
          if (start) begin
            prev_msb <= sl.idr ? '0 : cs.prev_poc_msb;
            prev_lsb <= sl.idr ? '0 : cs.prev_poc_lsb;
            prev_frame_num <= cs.prev_frame_num;
            prev_offset <= cs.prev_mmco5 ? '0 : cs.prev_frame_num_offset;
            state <= P_COUNT;
          end
        end
        P_COUNT: begin
          poc_top <= top_new;
          poc_bottom <= bottom_new;
          poc_msb <= msb_new;
          frame_num_offset <= offset_new;
          if (sl.seq.poc_type == 2'd1) begin
            abs_frame_num <= (cycle_length == '0) ? '0 : offset_new + 32'(sl.frame_num) -
                32'((sl.nal_ref_idc == 2'd0) && ((offset_new + 32'(sl.frame_num)) != '0));
            div_dividend <= offset_new + 32'(sl.frame_num) - 32'd1 -
                32'((sl.nal_ref_idc == 2'd0) && ((offset_new + 32'(sl.frame_num)) != '0));
            div_remainder <= '0;
            div_quotient <= '0;
            div_step <= '0;
            state <= P_DIV;
          end else begin
            state <= P_DONE;
          end
        end
        P_DIV: begin
          div_dividend <= {div_dividend[30:0], 1'b0};
          if (trial >= cycle_length) begin
            div_remainder <= trial - cycle_length;
            div_quotient  <= {div_quotient[30:0], 1'b1};
          end else begin
            div_remainder <= trial;
            div_quotient  <= {div_quotient[30:0], 1'b0};
          end
          div_step <= div_step + 6'd1;
          if (div_step == 6'd31) begin
            offset_index <= '0;
            offset_pending <= 1'b0;
            offset_sum_all <= '0;
            offset_sum_part <= '0;
            state <= P_SUM;
          end
        end
        P_SUM: begin
          // Offsets arrive one cycle after their index
          offset_pending <= poc_offset_req;
          offset_pending_index <= offset_index;
          if (poc_offset_req) begin
            offset_index <= offset_index + 8'd1;
          end
          if (offset_pending) begin
            offset_sum_all <= offset_sum_all + poc_offset;
            if (32'(offset_pending_index) <= div_remainder) begin
              offset_sum_part <= offset_sum_part + poc_offset;
            end
          end
          if (!poc_offset_req && !offset_pending) begin
            state <= P_FINISH;
          end
        end
        P_FINISH: begin
          // A field takes its own parity's count for both POCs
          if (!sl.field_pic) begin
            poc_top <= expected + sl.delta_poc0;
            poc_bottom <= expected + sl.delta_poc0 + sl.seq.offset_for_top_to_bottom + sl.delta_poc1;
          end else if (sl.bottom_field) begin
            poc_top <= expected + sl.seq.offset_for_top_to_bottom + sl.delta_poc0;
            poc_bottom <= expected + sl.seq.offset_for_top_to_bottom + sl.delta_poc0;
          end else begin
            poc_top <= expected + sl.delta_poc0;
            poc_bottom <= expected + sl.delta_poc0;
          end
          state <= P_DONE;
        end
        default: begin
          state <= P_IDLE;
        end
      endcase
    end
  end

  assign done = (state == P_DONE);

  // Sequence and context fields this block does not use
  logic unused;
  assign unused = ^{sl, cs};

endmodule
