// Record layout check against ntv_pkg
module ntv_records_tb;
  import ntv_pkg::*;

  import "DPI-C" function int records_check_word(
    input int id,
    input bit [255:0] bits
  );
  import "DPI-C" function int records_check_cmd(input bit [511:0] bits);
  import "DPI-C" function int records_report();

  pic_rec_t pic;
  slice_rec_t slice;
  ref_entry_t ref_entry;
  weight_entry_t weight;
  mb_rec_t mb;
  mv_t mv;
  coef_pair_t coef;
  conceal_rec_t conceal;
  end_rec_t end_rec;
  cmd_entry_t cmd;
  cpl_entry_t cpl;

  initial begin
    // Picture record
    pic = '0;
    pic.kind = REC_PIC;
    pic.words = 8'd1;
    pic.pic_num = 32'h89AB_CDEF;
    pic.ctx = 4'h5;
    pic.job = 4'hA;
    pic.slot = 5'h13;
    pic.width_mbs = 9'h15A;
    pic.height_mbs = 8'hC3;
    pic.serial = 16'h7E81;
    pic.poc_top = -32'sd5;
    pic.poc_bottom = 32'sh1234_5678;
    pic.structure = FIELD_BOTTOM;
    pic.chroma_format = 2'd1;
    pic.frame_mbs_only = 1'b1;
    pic.mbaff = 1'b0;
    pic.second_field = 1'b1;
    pic.idr = 1'b0;
    pic.nal_ref = 1'b1;
    void'(records_check_word(0, pic));

    // Slice record word 0
    slice = '0;
    slice.kind = REC_SLICE;
    slice.words = 8'd56;
    slice.slice_num = 16'hBEEF;
    slice.first_mb = 16'h1357;
    slice.slice_type = SLICE_B;
    slice.structure = FIELD_TOP;
    slice.mbaff = 1'b1;
    slice.cabac = 1'b0;
    slice.cabac_init_idc = 2'd2;
    slice.slice_qp = 6'd37;
    slice.chroma_qp_offset = -5'sd7;
    slice.second_chroma_qp_offset = 5'sd11;
    slice.disable_deblocking = 2'd2;
    slice.alpha_offset_div2 = -4'sd3;
    slice.beta_offset_div2 = 4'sd5;
    slice.constrained_intra = 1'b1;
    slice.transform_8x8_mode = 1'b0;
    slice.direct_8x8_inference = 1'b1;
    slice.direct_spatial = 1'b0;
    slice.weighted_pred = 1'b1;
    slice.weighted_bipred_idc = 2'd2;
    slice.luma_log2_denom = 3'd5;
    slice.chroma_log2_denom = 3'd3;
    slice.num_ref_l0 = 6'd32;
    slice.num_ref_l1 = 6'd17;
    void'(records_check_word(1, slice));

    // Reference list entry
    ref_entry = '0;
    ref_entry.poc_top = 32'sh7654_3210;
    ref_entry.poc_bottom = -32'sd1000;
    ref_entry.serial = 16'hA5C3;
    ref_entry.slot = 5'd29;
    ref_entry.valid = 1'b1;
    ref_entry.parity = FIELD_TOP;
    ref_entry.long_term = 1'b0;
    ref_entry.substitute = 1'b1;
    ref_entry.errored = 1'b1;
    void'(records_check_word(2, {128'b0, ref_entry}));

    // Weight entry
    weight = '0;
    weight.luma_weight = -9'sd128;
    weight.luma_offset = 8'sd127;
    weight.cb_weight = 9'sd255;
    weight.cb_offset = -8'sd1;
    weight.cr_weight = 9'sd3;
    weight.cr_offset = -8'sd128;
    weight.luma_flag = 1'b1;
    weight.chroma_flag = 1'b0;
    void'(records_check_word(3, {192'b0, weight}));

    // Macroblock record word 0
    mb = '0;
    mb.kind = REC_MB;
    mb.words = 8'd43;
    mb.mb_addr = 16'h2468;
    mb.mb_x = 8'd201;
    mb.mb_y = 8'd77;
    mb.mb_class = MB_INTER;
    mb.part = PART_8X16;
    mb.part_pred[0] = 2'd3;
    mb.part_pred[1] = 2'd1;
    for (int i = 0; i < 4; i++) begin
      mb.sub_part[i] = 2'(i);
      mb.sub_pred[i] = 2'(3 - i);
    end
    mb.intra16_mode = 2'd3;
    mb.intra_chroma_mode = 2'd1;
    for (int i = 0; i < 16; i++) mb.intra_modes[i] = 4'((i * 7 + 3) % 16);
    for (int l = 0; l < 2; l++)
    for (int i = 0; i < 4; i++) mb.ref_idx[l][i] = 5'(l * 13 + i * 5 + 1);
    mb.qp = 6'd51;
    mb.transform_8x8 = 1'b1;
    mb.field = 1'b0;
    mb.cbp = 6'h2D;
    mb.nonzero = 16'hC35A;
    mb.coef_count = 9'd300;
    mb.emap = EMAP_SUBSTITUTED;
    void'(records_check_word(4, mb));

    // Motion vector and coefficient pair
    mv.x = -16'sd2049;
    mv.y = 16'sd511;
    void'(records_check_word(5, {224'b0, mv}));
    coef = '0;
    coef.level = -16'sd2063;
    coef.block = 6'd27;
    coef.position = 6'd63;
    void'(records_check_word(6, {224'b0, coef}));

    // Conceal-run record
    conceal = '0;
    conceal.kind = REC_CONCEAL;
    conceal.words = 8'd1;
    conceal.first_mb = 16'h0F0F;
    conceal.count = 16'h8001;
    conceal.mode = CONCEAL_SPATIAL;
    conceal.ref_pic = ref_entry;
    void'(records_check_word(7, conceal));

    // End and abort records
    end_rec = '0;
    end_rec.kind = REC_END;
    end_rec.words = 8'd1;
    end_rec.errmb = 32'hDEAD_BEEF;
    end_rec.slices = 16'd300;
    end_rec.bad_slices = 16'd7;
    void'(records_check_word(8, end_rec));

    // Command entry
    cmd = '0;
    cmd.opcode = OP_OPEN;
    cmd.ctx = 8'd9;
    cmd.tag = 32'hCAFE_F00D;
    cmd.addr0 = 64'h0000_0080_0000_0000;
    cmd.addr1 = 64'h0000_0012_9000_0000;
    cmd.len0 = 32'd18;
    cmd.len1 = 32'h0030_0000;
    cmd.len2 = 32'h0300_0000;
    void'(records_check_cmd(cmd));

    // Completion entry
    cpl = '0;
    cpl.kind = CPL_PIC;
    cpl.ctx = 8'd2;
    cpl.code = PS_MBAFF;
    cpl.slot = 8'd5;
    cpl.tag = 32'd77;
    cpl.word2 = 32'd34;
    cpl.word3 = 32'd3;
    void'(records_check_word(9, cpl));

    if (records_report() != 0) $fatal(1, "record layout mismatch");
    $finish;
  end
endmodule
