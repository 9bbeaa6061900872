// Reference picture marking
module ntv_dpb_mark
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input dpb_entry_t [MAX_SLOTS-1:0] table_q,
    input logic final_step,  // sliding window and current picture, else one MMCO
    input slice_ctl_t pic,
    input logic [SLOT_W-1:0] pic_entry,
    input logic pic_second,
    input logic [5:0] mmco_index,
    input logic mark_current_long,
    input logic [16:0] max_frame_num,
    input logic [5:0] short_count,
    input logic [5:0] long_count,
    input logic oldest_found,
    input logic [SLOT_W-1:0] oldest_entry,
    input logic [4:0] max_long_idx_plus1,
    output dpb_entry_t [MAX_SLOTS-1:0] table_next,
    output logic mmco_bad,
    output logic set_current_long,
    output logic long_limit_valid,
    output logic [4:0] long_limit
);

  // Picture an MMCO names (H.264 8.2.5.4); a field counts field picture numbers, odd for its own parity
  mmco_t mmco;
  logic [1:0] current_bit;
  logic signed [18:0] curr_pic_num;
  logic signed [18:0] mmco_pic_num;
  logic mmco_found;
  logic [SLOT_W-1:0] mmco_entry;
  logic [1:0] mmco_bit;

  assign mmco = pic.mmcos[mmco_index[4:0]];
  assign current_bit = !pic.field_pic ? 2'b11 : (pic.bottom_field ? 2'b10 : 2'b01);
  assign curr_pic_num = pic.field_pic ? {2'b00, pic.frame_num, 1'b1} : 19'(pic.frame_num);

  always_comb begin
    logic signed [18:0] number;
    logic [1:0] marks;
    mmco_pic_num = (mmco.op == 3'd2) ? 19'(mmco.long_term_pic_num) :
        curr_pic_num - 19'(mmco.diff_pic_nums_minus1) - 19'd1;
    mmco_found = 1'b0;
    mmco_entry = '0;
    mmco_bit = '0;
    for (int e = 0; e < MAX_SLOTS; e++) begin
      for (int p = 1; p <= 2; p++) begin
        marks = (mmco.op == 3'd2) ? table_q[e].long_fields : table_q[e].short_fields;
        number = (mmco.op == 3'd2) ? 19'(table_q[e].long_idx) :
            19'(wrap_of(table_q[e].frame_num, pic.frame_num, max_frame_num));
        if (pic.field_pic) begin
          number = {number[17:0], (2'(p) == current_bit)};
        end
        if (table_q[e].used && (SLOT_W'(e) != pic_entry) &&
            (pic.field_pic ? ((marks & 2'(p)) != '0) : ((p == 1) && (marks != '0))) &&
            (number == mmco_pic_num)) begin
          mmco_found = 1'b1;
          mmco_entry = SLOT_W'(e);
          mmco_bit   = pic.field_pic ? 2'(p) : 2'b11;
        end
      end
    end
  end

  // An MMCO that names no picture, or a long-term index beyond MaxLongTermFrameIdx, is bad and skipped
  logic index_over;
  assign index_over = (5'(mmco.long_term_frame_idx) >= max_long_idx_plus1);
  assign mmco_bad = !final_step && ((((mmco.op == 3'd1) || (mmco.op == 3'd2) || (mmco.op == 3'd3)) &&
      !mmco_found) || (((mmco.op == 3'd3) || (mmco.op == 3'd6)) && index_over));

  // Reference flags after this step; entries left without a role are freed later. Every entry is
  // updated through its own select, so no write has a variable index.
  logic sliding;
  logic [1:0] mmco_marks;
  assign sliding = final_step && (pic.nal_ref_idc != 2'd0) && !pic.idr && !pic.adaptive_marking && !pic_second &&
      oldest_found && ((short_count + long_count) >= ((pic.seq.max_num_ref_frames == '0) ? 6'd1 :
                                                       pic.seq.max_num_ref_frames));
  assign mmco_marks = ((pic.field_pic && (table_q[mmco_entry].long_fields != '0) &&
                        (table_q[mmco_entry].long_idx == mmco.long_term_frame_idx[3:0])) ?
                       table_q[mmco_entry].long_fields : 2'b00) | mmco_bit;

  always_comb begin
    table_next = table_q;
    set_current_long = 1'b0;
    long_limit_valid = 1'b0;
    long_limit = '0;
    if (!final_step && !mmco_bad) begin
      case (mmco.op)
        3'd4, 3'd5: begin
          long_limit_valid = 1'b1;
          long_limit = (mmco.op == 3'd4) ? mmco.max_long_term_frame_idx_plus1[4:0] : 5'd0;
        end
        3'd6: begin
          set_current_long = 1'b1;
        end
        default: begin
        end
      endcase
    end else if (final_step && (pic.nal_ref_idc != 2'd0) && pic.idr) begin
      long_limit_valid = 1'b1;
      long_limit = pic.long_term_reference ? 5'd1 : 5'd0;
    end

    for (int e = 0; e < MAX_SLOTS; e++) begin
      logic named;
      logic current;
      logic same_index;
      named = (SLOT_W'(e) == mmco_entry);
      current = (SLOT_W'(e) == pic_entry);
      same_index = (table_q[e].long_fields != '0) && (table_q[e].long_idx == mmco.long_term_frame_idx[3:0]);
      if (!final_step && !mmco_bad) begin
        case (mmco.op)
          3'd1: begin
            if (named) begin
              table_next[e].short_fields = table_q[e].short_fields & ~mmco_bit;
            end
          end
          3'd2: begin
            if (named) begin
              table_next[e].long_fields = table_q[e].long_fields & ~mmco_bit;
            end
          end
          // Another picture holding the index loses it; a field joins its frame's index
          3'd3: begin
            if (named) begin
              table_next[e].short_fields = table_q[e].short_fields & ~mmco_bit;
              table_next[e].long_fields = mmco_marks;
              table_next[e].long_idx = mmco.long_term_frame_idx[3:0];
            end else if (same_index) begin
              table_next[e].long_fields = '0;
            end
          end
          3'd4: begin
            if ((table_q[e].long_fields != '0) &&
                (5'(table_q[e].long_idx) >= mmco.max_long_term_frame_idx_plus1[4:0])) begin
              table_next[e].long_fields = '0;
            end
          end
          3'd5: begin
            table_next[e].short_fields = '0;
            table_next[e].long_fields  = '0;
          end
          3'd6: begin
            if (current) begin
              table_next[e].long_idx = mmco.long_term_frame_idx[3:0];
            end else if (same_index) begin
              table_next[e].long_fields = '0;
            end
          end
          default: begin
          end
        endcase
      end else if (final_step && (pic.nal_ref_idc != 2'd0)) begin
        // Sliding window, which a second field skips
        if (sliding && (SLOT_W'(e) == oldest_entry)) begin
          table_next[e].short_fields = '0;
        end
        if (current && mark_current_long) begin
          table_next[e].long_fields = table_q[e].long_fields | current_bit;
        end else if (current) begin
          table_next[e].short_fields = table_q[e].short_fields | current_bit;
        end
      end
    end
  end

  // Slice fields marking does not use
  logic unused;
  assign unused = ^{pic, mmco_index[5]};

endmodule
