// Ring records to the macroblock decoder
module ntv_dpb_rec
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input rec_sel_e select,
    input logic [5:0] word_count,
    ntv_recw_if.source recw,
    input logic word_valid,
    input beat_t word_data,
    output logic word_ready,
    input ctx_t ctx,
    input job_t job,
    input slice_ctl_t pic,
    input logic pic_second,
    input logic [SLOT_W-1:0] pic_slot,
    input serial_t pic_serial,
    input poc_t pic_poc_top,
    input poc_t pic_poc_bottom,
    input logic [16:0] expected_mb,
    input logic [16:0] gap_end,
    input logic recent_found,
    input dpb_entry_t recent,
    input logic conceal_own,  // conceal from the other field of the current slot
    input dpb_entry_t own,
    input logic [15:0] pic_errmb,
    input logic [15:0] pic_slices,
    input logic [15:0] pic_bad,
    input slice_rec_t srec,
    input logic [15:0] slice_num,
    input ref_entry_t [1:0][MAX_REFS-1:0] lists
);

  pic_rec_t pic_rec;
  conceal_rec_t conceal_rec;
  end_rec_t end_rec;
  slice_rec_t slice_word0;

  always_comb begin
    pic_rec = '0;
    pic_rec.kind = REC_PIC;
    pic_rec.words = 8'd1;
    pic_rec.pic_num = 32'(pic.frame_num);
    pic_rec.ctx = ctx;
    pic_rec.job = job;
    pic_rec.slot = pic_slot;
    pic_rec.width_mbs = pic.seq.width_mbs;
    pic_rec.height_mbs = pic.seq.height_mbs;
    pic_rec.serial = pic_serial;
    pic_rec.poc_top = pic_poc_top;
    pic_rec.poc_bottom = pic_poc_bottom;
    pic_rec.structure = !pic.field_pic ? FIELD_FRAME : (pic.bottom_field ? FIELD_BOTTOM : FIELD_TOP);
    pic_rec.second_field = pic_second;
    pic_rec.chroma_format = pic.seq.chroma_format;
    pic_rec.frame_mbs_only = pic.seq.frame_mbs_only;
    pic_rec.mbaff = pic.seq.mbaff && !pic.field_pic;
    pic_rec.idr = pic.idr;
    pic_rec.nal_ref = (pic.nal_ref_idc != 2'd0);

    conceal_rec = '0;
    conceal_rec.kind = REC_CONCEAL;
    conceal_rec.words = 8'd1;
    conceal_rec.first_mb = mb_addr_t'(expected_mb);
    conceal_rec.count = 16'(gap_end - expected_mb);
    conceal_rec.mode = recent_found ? CONCEAL_TEMPORAL : CONCEAL_SPATIAL;
    if (conceal_own) begin
      conceal_rec.mode = CONCEAL_TEMPORAL;
      conceal_rec.ref_pic.valid = 1'b1;
      conceal_rec.ref_pic.slot = pic_slot;
      conceal_rec.ref_pic.serial = pic_serial;
      conceal_rec.ref_pic.poc_top = pic_poc_top;
      conceal_rec.ref_pic.poc_bottom = pic_poc_bottom;
      conceal_rec.ref_pic.parity = pic.bottom_field ? FIELD_TOP : FIELD_BOTTOM;
      conceal_rec.ref_pic.long_term = own.long_fields != '0;
      conceal_rec.ref_pic.errored = own.errored;
    end else if (recent_found) begin
      conceal_rec.ref_pic.valid = 1'b1;
      conceal_rec.ref_pic.slot = recent.slot;
      conceal_rec.ref_pic.serial = recent.serial;
      conceal_rec.ref_pic.poc_top = recent.poc_top;
      conceal_rec.ref_pic.poc_bottom = recent.poc_bottom;
      conceal_rec.ref_pic.long_term = &recent.long_fields;
      conceal_rec.ref_pic.errored = recent.errored;
      // Copy the field of the current parity, or the other one where the reference lacks it
      if (pic.field_pic) begin
        conceal_rec.ref_pic.parity = (recent.fields[pic.bottom_field] ? pic.bottom_field : !pic.bottom_field) ?
            FIELD_BOTTOM : FIELD_TOP;
      end
    end

    end_rec = '0;
    end_rec.kind = REC_END;
    end_rec.words = 8'd1;
    end_rec.errmb = 32'(pic_errmb);
    end_rec.slices = pic_slices;
    end_rec.bad_slices = pic_bad;

    slice_word0 = srec;
    slice_word0.slice_num = slice_num;
  end

  always_comb begin
    recw.valid = 1'b0;
    recw.ctx   = ctx;
    recw.job   = job;
    recw.data  = '0;
    recw.first = 1'b0;
    recw.last  = 1'b0;
    word_ready = 1'b0;
    case (select)
      REC_SEL_PIC: begin
        recw.valid = 1'b1;
        recw.data  = beat_t'(pic_rec);
        recw.first = 1'b1;
        recw.last  = 1'b1;
      end
      REC_SEL_CONCEAL: begin
        recw.valid = (gap_end > expected_mb);
        recw.data  = beat_t'(conceal_rec);
        recw.first = 1'b1;
        recw.last  = 1'b1;
      end
      REC_SEL_WORD0: begin
        recw.valid = 1'b1;
        recw.data  = beat_t'(slice_word0);
        recw.first = 1'b1;
      end
      REC_SEL_PASS: begin
        recw.valid = word_valid;
        recw.data  = word_data;
        recw.last  = (word_count == 6'd55);
        word_ready = recw.ready;
      end
      REC_SEL_LIST: begin
        recw.valid = 1'b1;
        recw.data = {
          lists[word_count>=6'(SLICE_LIST1_WORD)][{word_count[3:0]+4'd8, 1'b1}],
          lists[word_count>=6'(SLICE_LIST1_WORD)][{word_count[3:0]+4'd8, 1'b0}]
        };
      end
      REC_SEL_END: begin
        recw.valid = 1'b1;
        recw.data  = beat_t'(end_rec);
        recw.first = 1'b1;
        recw.last  = 1'b1;
      end
      default: begin
      end
    endcase
  end


  // Picture fields the records do not carry
  logic unused;
  assign unused = ^{pic, recent, own};

endmodule
