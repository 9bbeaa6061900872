// Reference picture marking
module ntv_dpb_mark
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input dpb_entry_t [MAX_SLOTS-1:0] table_q,
    input logic final_step,  // sliding window and current picture, else one MMCO
    input slice_ctl_t pic,
    input logic [SLOT_W-1:0] pic_entry,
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

  // Picture an MMCO names (H.264 8.2.5.4)
  mmco_t mmco;
  logic mmco_found;
  logic [SLOT_W-1:0] mmco_entry;
  logic signed [17:0] mmco_pic_num;

  assign mmco = pic.mmcos[mmco_index[4:0]];

  always_comb begin
    mmco_pic_num = 18'(pic.frame_num) - 18'(mmco.diff_pic_nums_minus1) - 18'd1;
    mmco_found   = 1'b0;
    mmco_entry   = '0;
    for (int e = 0; e < MAX_SLOTS; e++) begin
      if (table_q[e].used && (SLOT_W'(e) != pic_entry)) begin
        if ((mmco.op == 3'd2) ? (table_q[e].long_ref && (5'(table_q[e].long_idx) == mmco.long_term_pic_num)) :
            (table_q[e].short_ref &&
             (wrap_of(
                table_q[e].frame_num, pic.frame_num, max_frame_num
            ) == mmco_pic_num))) begin
          mmco_found = 1'b1;
          mmco_entry = SLOT_W'(e);
        end
      end
    end
  end

  // An MMCO that names no picture, or a long-term index beyond MaxLongTermFrameIdx, is bad and skipped
  logic index_over;
  assign index_over = (5'(mmco.long_term_frame_idx) >= max_long_idx_plus1);
  assign mmco_bad = !final_step && ((((mmco.op == 3'd1) || (mmco.op == 3'd2) || (mmco.op == 3'd3)) &&
      !mmco_found) || (((mmco.op == 3'd3) || (mmco.op == 3'd6)) && index_over));

  // Reference flags after this step; entries left without a role are freed later
  always_comb begin
    table_next = table_q;
    set_current_long = 1'b0;
    long_limit_valid = 1'b0;
    long_limit = '0;
    if (!final_step && mmco_bad) begin
      table_next = table_q;
    end else if (!final_step) begin
      case (mmco.op)
        3'd1, 3'd2: begin
          if (mmco_found) begin
            table_next[mmco_entry].short_ref = 1'b0;
            table_next[mmco_entry].long_ref  = 1'b0;
          end
        end
        3'd3: begin
          for (int e = 0; e < MAX_SLOTS; e++) begin
            if (table_q[e].long_ref && (table_q[e].long_idx == mmco.long_term_frame_idx[3:0])) begin
              table_next[e].long_ref = 1'b0;
            end
          end
          if (mmco_found) begin
            table_next[mmco_entry].short_ref = 1'b0;
            table_next[mmco_entry].long_ref  = 1'b1;
            table_next[mmco_entry].long_idx  = mmco.long_term_frame_idx[3:0];
          end
        end
        3'd4: begin
          long_limit_valid = 1'b1;
          long_limit = mmco.max_long_term_frame_idx_plus1[4:0];
          for (int e = 0; e < MAX_SLOTS; e++) begin
            if (table_q[e].long_ref && (5'(table_q[e].long_idx) >= mmco.max_long_term_frame_idx_plus1[4:0])) begin
              table_next[e].long_ref = 1'b0;
            end
          end
        end
        3'd5: begin
          long_limit_valid = 1'b1;
          for (int e = 0; e < MAX_SLOTS; e++) begin
            if (SLOT_W'(e) != pic_entry) begin
              table_next[e].short_ref = 1'b0;
              table_next[e].long_ref  = 1'b0;
            end
          end
        end
        3'd6: begin
          for (int e = 0; e < MAX_SLOTS; e++) begin
            if (table_q[e].long_ref && (table_q[e].long_idx == mmco.long_term_frame_idx[3:0])) begin
              table_next[e].long_ref = 1'b0;
            end
          end
          set_current_long = 1'b1;
          table_next[pic_entry].long_idx = mmco.long_term_frame_idx[3:0];
        end
        default: begin
        end
      endcase
    end else if (pic.nal_ref_idc != 2'd0) begin
      if (pic.idr) begin
        long_limit_valid = 1'b1;
        long_limit = pic.long_term_reference ? 5'd1 : 5'd0;
      end else if (!pic.adaptive_marking && oldest_found &&
                   ((short_count + long_count) >= ((pic.seq.max_num_ref_frames == '0) ? 6'd1 :
                                                   pic.seq.max_num_ref_frames))) begin
        // Sliding window
        table_next[oldest_entry].short_ref = 1'b0;
      end
      table_next[pic_entry].short_ref = !mark_current_long;
      table_next[pic_entry].long_ref  = mark_current_long;
    end
  end

  // Slice fields marking does not use
  logic unused;
  assign unused = ^{pic, mmco_index[5]};

endmodule
