// Neighbor context of the macroblock layer
module ntv_mbsyn_nbr
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice and macroblock position
    input logic slice_start,
    input mb_addr_t first_mb,
    input logic [MB_COLS_W-1:0] width_mbs,
    input logic constrained_intra,
    input logic mono,
    input logic mbaff,
    input logic mb_field,
    input mb_addr_t mb_addr,
    input logic [MB_POS_W-1:0] mb_x,
    input logic [MB_POS_W-1:0] mb_y,

    // Line buffer read at macroblock start, edges written at commit
    input logic nbr_rd,
    input logic latch_top,
    input logic nbr_we,
    input logic pair_begin,

    // Current macroblock
    input mb_class_e mb_class,
    input logic transform_8x8,
    input logic [5:0] cbp,
    input logic [15:0][3:0] modes,
    input logic [15:0][4:0] total_luma,
    input logic [3:0][4:0] total_cb,
    input logic [3:0][4:0] total_cr,
    input logic [3:0] mode_step,
    input logic [4:0] seq_step,
    input logic [1:0] chroma_mode,
    input logic [1:0] intra16_mode,
    input logic [2:0] dc_cbf,
    input logic [1:0][3:0][REF_IDX_W-1:0] ref_idx,
    input logic [1:0][15:0][1:0][MVD_SUM_W-1:0] mvd_abs,  // raster order

    // Field flag of a pair without mb_field_decoding_flag, and an intra mode without its samples
    output logic field_inferred,
    output logic [1:0] field_inc,
    output logic intra_bad,

    // CABAC neighbor facts and coded_block_flag context of the block at step
    output cabac_nbr_t cabac_nbr,
    output logic [3:0] block_cat,
    output logic [1:0] cbf_inc,

    // The same for the next coded block, with the current one still empty
    input  logic [4:0] ahead_step,
    output logic [3:0] ahead_cat,
    output logic [1:0] ahead_cbf_inc,
    output logic [1:0] ahead_cbf_inc_coded,
    input  logic [4:0] first_step,
    output logic [3:0] first_cat,
    output logic [1:0] first_cbf_inc,

    // Intra mode of the block at step from prev_intra_pred_mode_flag and rem_intra_pred_mode
    input  logic [3:0] mode_bits,
    output logic [3:0] mode_raster,
    output logic [3:0] mode_final,

    // Residual block at step
    output logic seq_present,
    output logic [3:0] seq_block,
    output logic seq_chroma,
    output logic seq_cr,
    output logic [1:0] seq_chroma_index,
    output resid_req_t resid_req,
    output logic [5:0] handoff_block,
    output scan_e handoff_scan
);

  // Edges as the current macroblock sees them, after the MBAFF neighbor mapping
  nbr_t top;
  nbr_t left;
  logic left_avail;
  logic top_avail;
  logic [3:0] left_inter;
  logic corner_avail;
  logic corner_is_inter;
  nbr_t own_bottom;
  nbr_t own_right;

  ntv_mbsyn_edges u_edges (
      .clk(clk),
      .rst_n(rst_n),
      .slice_start(slice_start),
      .first_mb(first_mb),
      .width_mbs(width_mbs),
      .mbaff(mbaff),
      .mb_field(mb_field),
      .mb_addr(mb_addr),
      .mb_x(mb_x),
      .mb_y(mb_y),
      .nbr_rd(nbr_rd),
      .latch_top(latch_top),
      .nbr_we(nbr_we),
      .pair_begin(pair_begin),
      .own_bottom(own_bottom),
      .own_right(own_right),
      .top(top),
      .left(left),
      .top_avail(top_avail),
      .left_avail(left_avail),
      .left_inter(left_inter),
      .corner_avail(corner_avail),
      .corner_is_inter(corner_is_inter),
      .field_inferred(field_inferred),
      .field_inc(field_inc)
  );

  // Collect the edges this macroblock leaves for its neighbors
  always_comb begin
    own_bottom = '0;
    own_right = '0;
    own_bottom.inter = !((mb_class == MB_I4X4) || (mb_class == MB_I8X8) ||
                         (mb_class == MB_I16X16) || (mb_class == MB_IPCM));
    own_right.inter = own_bottom.inter;
    own_bottom.cabac.i_nxn = (mb_class == MB_I4X4) || (mb_class == MB_I8X8);
    own_bottom.cabac.t8 = transform_8x8;
    own_bottom.cabac.chroma_nz = !own_bottom.inter && (mb_class != MB_IPCM) && (chroma_mode != 2'd0);
    own_bottom.cabac.cbp = (mb_class == MB_IPCM) ? 6'b10_1111 : cbp;
    own_bottom.cabac.dc_cbf = dc_cbf;
    own_bottom.cabac.skip = (mb_class == MB_P_SKIP) || (mb_class == MB_B_SKIP);
    own_bottom.cabac.direct16 = (mb_class == MB_B_SKIP) || (mb_class == MB_B_DIRECT);
    for (int list = 0; list < 2; list++) begin
      for (int index = 0; index < 4; index++) begin
        own_bottom.cabac.ref_gt0[list][index] = (mb_class == MB_INTER) && (ref_idx[list][index] != '0);
        own_bottom.cabac.ref_gt1[list][index] = (mb_class == MB_INTER) && (ref_idx[list][index] > 1);
      end
    end
    own_right.cabac = own_bottom.cabac;
    for (int list = 0; list < 2; list++) begin
      for (int index = 0; index < 4; index++) begin
        own_bottom.cabac.mvd_edge[list][index] = mvd_abs[list][12+index];
        own_right.cabac.mvd_edge[list][index]  = mvd_abs[list][index*4+3];
      end
    end
    for (int index = 0; index < 4; index++) begin
      own_bottom.total_luma[index] = total_luma[12+index];
      own_right.total_luma[index] = total_luma[index*4+3];
      own_bottom.modes[index] = modes[12+index];
      own_right.modes[index] = modes[index*4+3];
    end
    for (int index = 0; index < 2; index++) begin
      own_bottom.total_cb[index] = total_cb[2+index];
      own_bottom.total_cr[index] = total_cr[2+index];
      own_right.total_cb[index]  = total_cb[index*2+1];
      own_right.total_cr[index]  = total_cr[index*2+1];
    end
  end


  // Intra mode prediction for the block at step
  logic [3:0] mode_a;
  logic [3:0] mode_b;
  logic mode_dc;
  logic [3:0] mode_pred;
  logic [3:0] mode_rem;

  always_comb begin
    mode_raster = blk_to_raster((mb_class == MB_I8X8) ? {mode_step[1:0], 2'b00} : mode_step[3:0]);
    mode_dc = 1'b0;
    if (mode_raster[1:0] != 2'd0) begin
      mode_a = modes[mode_raster-4'd1];
    end else begin
      mode_a  = left.modes[mode_raster[3:2]];
      mode_dc = !left_avail || (constrained_intra && left_inter[mode_raster[3:2]]);
    end
    if (mode_raster[3:2] != 2'd0) begin
      mode_b = modes[mode_raster-4'd4];
    end else begin
      mode_b  = top.modes[mode_raster[1:0]];
      mode_dc = mode_dc || !top_avail || (constrained_intra && top.inter);
    end
    mode_pred = mode_dc ? 4'd2 : ((mode_a < mode_b) ? mode_a : mode_b);
    mode_rem = {1'b0, mode_bits[2:0]};
    mode_final = mode_bits[3] ? mode_pred : ((mode_rem < mode_pred) ? mode_rem : (mode_rem + 4'd1));
  end
  // Intra modes that read samples of a missing or, under constrained intra, an inter neighbor
  logic sample_left;
  logic sample_top;
  logic sample_corner;

  assign sample_left = left_avail && !(constrained_intra && left.inter);
  assign sample_top = top_avail && !(constrained_intra && top.inter);
  assign sample_corner = corner_avail && !(constrained_intra && corner_is_inter);

  function automatic logic mode_needs_missing(input logic [2:0] needs, input logic has_left,
                                              input logic has_top, input logic has_corner);
    return (needs[0] && !has_left) || (needs[1] && !has_top) || (needs[2] && !has_corner);
  endfunction

  // Neighbors each mode reads: bit 0 left, bit 1 top, bit 2 top-left
  function automatic logic [2:0] nxn_needs(input logic [3:0] mode);
    case (mode)
      4'd0, 4'd3, 4'd7: return 3'b010;
      4'd1, 4'd8: return 3'b001;
      4'd4, 4'd5, 4'd6: return 3'b111;
      default: return 3'b000;
    endcase
  endfunction

  always_comb begin
    logic [2:0] chroma_needs;
    logic [2:0] luma_needs;
    logic inside_left;
    logic inside_top;
    inside_left = 1'b0;
    inside_top  = 1'b0;
    case (chroma_mode)
      2'd1: chroma_needs = 3'b001;
      2'd2: chroma_needs = 3'b010;
      2'd3: chroma_needs = 3'b111;
      default: chroma_needs = 3'b000;
    endcase
    case (intra16_mode)
      2'd0: luma_needs = 3'b010;
      2'd1: luma_needs = 3'b001;
      2'd3: luma_needs = 3'b111;
      default: luma_needs = 3'b000;
    endcase
    intra_bad = 1'b0;
    if ((mb_class == MB_I4X4) || (mb_class == MB_I8X8) || (mb_class == MB_I16X16)) begin
      intra_bad = !mono && mode_needs_missing(chroma_needs, sample_left, sample_top, sample_corner);
    end
    if (mb_class == MB_I16X16) begin
      intra_bad = intra_bad ||
          mode_needs_missing(luma_needs, sample_left, sample_top, sample_corner);
    end

    // 8x8 modes sit in all four entries, and the inner entries add no condition
    if ((mb_class == MB_I4X4) || (mb_class == MB_I8X8)) begin
      for (int raster = 0; raster < 16; raster++) begin
        inside_left = (raster % 4) != 0;
        inside_top = (raster / 4) != 0;
        intra_bad = intra_bad || mode_needs_missing(
          nxn_needs(
            modes[raster]
          ),
          inside_left || sample_left,
          inside_top || sample_top,
          (inside_left && inside_top) || (inside_top ? sample_left : (inside_left ? sample_top : sample_corner))
        );
      end
    end
  end

  assign cabac_nbr = '{
          left_avail: left_avail,
          top_avail: top_avail,
          left: left.cabac,
          top: top.cabac
      };

  // ctxBlockCat, and coded_block_flag of the neighbors of the block at a sequence step; a missing
  // neighbor counts as coded for an intra macroblock
  function automatic logic [5:0] block_context(input logic [4:0] at, input logic [4:0] current,
                                               input logic current_coded);
    logic [3:0] cat;
    logic [1:0] inc;
    logic [3:0] block;
    logic [3:0] raster;
    logic chroma;
    logic cr;
    logic [1:0] index;
    logic coded_a;
    logic coded_b;
    logic avail_a;
    logic avail_b;

    block = 4'(at - 5'd1);
    chroma = (at > SEQ_CR_DC);
    cr = (at > 5'd22);
    index = 2'(at - 5'd19);
    raster = blk_to_raster((at == SEQ_LUMA_DC) ? 4'd0 : block);
    avail_a = 1'b1;
    avail_b = 1'b1;

    // Neighbor blocks A and B
    if (chroma) begin
      if (index[0]) begin
        coded_a = ((cr ? total_cr[index-2'd1] : total_cb[index-2'd1]) != '0) ||
            (current_coded && (current == at - 5'd1));
      end else begin
        coded_a = (cr ? left.total_cr[index[1]] : left.total_cb[index[1]]) != '0;
        avail_a = left_avail;
      end
      if (index[1]) begin
        coded_b = ((cr ? total_cr[index-2'd2] : total_cb[index-2'd2]) != '0) ||
            (current_coded && (current == at - 5'd2));
      end else begin
        coded_b = (cr ? top.total_cr[index[0]] : top.total_cb[index[0]]) != '0;
        avail_b = top_avail;
      end
    end else begin
      if (raster[1:0] != 2'd0) begin
        coded_a = (total_luma[raster-4'd1] != '0) || (current_coded && (current != SEQ_LUMA_DC) &&
            (current <= 5'd16) && (blk_to_raster(4'(current - 5'd1)) == raster - 4'd1));
      end else begin
        coded_a = (left.total_luma[raster[3:2]] != '0);
        avail_a = left_avail;
      end
      if (raster[3:2] != 2'd0) begin
        coded_b = (total_luma[raster-4'd4] != '0) || (current_coded && (current != SEQ_LUMA_DC) &&
            (current <= 5'd16) && (blk_to_raster(4'(current - 5'd1)) == raster - 4'd4));
      end else begin
        coded_b = (top.total_luma[raster[1:0]] != '0);
        avail_b = top_avail;
      end
    end

    // Category and increment
    if (at == SEQ_LUMA_DC) begin
      cat = 4'd0;
      inc = {
        top_avail ? top.cabac.dc_cbf[0] : !own_bottom.inter,
        left_avail ? left.cabac.dc_cbf[0] : !own_bottom.inter
      };
    end else if ((at == SEQ_CB_DC) || (at == SEQ_CR_DC)) begin
      cat = 4'd3;
      inc = {
        top_avail ? top.cabac.dc_cbf[(at==SEQ_CR_DC)?2 : 1] : !own_bottom.inter,
        left_avail ? left.cabac.dc_cbf[(at==SEQ_CR_DC)?2 : 1] : !own_bottom.inter
      };
    end else begin
      if (chroma) begin
        cat = 4'd4;
      end else if (mb_class == MB_I16X16) begin
        cat = 4'd1;
      end else begin
        cat = transform_8x8 ? 4'd5 : 4'd2;
      end
      inc = {avail_b ? coded_b : !own_bottom.inter, avail_a ? coded_a : !own_bottom.inter};
    end
    return {cat, inc};
  endfunction

  // Increments of the next block for an empty and for a coded current block
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] ahead_cat_coded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {ahead_cat, ahead_cbf_inc} = block_context(ahead_step, seq_step, 1'b0);
  assign {ahead_cat_coded, ahead_cbf_inc_coded} = block_context(ahead_step, seq_step, 1'b1);
  assign {first_cat, first_cbf_inc} = block_context(first_step, seq_step, 1'b0);

  // Residual block at each sequence step
  logic [3:0] seq_raster;
  logic [5:0] seq_na;
  logic [5:0] seq_nb;
  logic seq_avail_a;
  logic seq_avail_b;
  logic [5:0] seq_nc;

  always_comb begin
    seq_block = 4'(seq_step - 5'd1);
    seq_present = 1'b0;
    seq_chroma = (seq_step > SEQ_CR_DC);
    seq_cr = (seq_step > 5'd22);
    seq_chroma_index = 2'(seq_step - 5'd19);
    seq_raster = blk_to_raster((seq_step == SEQ_LUMA_DC) ? 4'd0 : seq_block[3:0]);
    if (seq_step == SEQ_LUMA_DC) begin
      seq_present = (mb_class == MB_I16X16);
    end else if (seq_step <= 5'd16) begin
      seq_present = cbp[{1'b0, seq_block[3:2]}];
    end else if (seq_step <= SEQ_CR_DC) begin
      seq_present = !mono && (cbp[5:4] != 2'd0);
    end else begin
      seq_present = !mono && cbp[5];
    end

    seq_na = '0;
    seq_nb = '0;
    seq_avail_a = 1'b1;
    seq_avail_b = 1'b1;
    if (seq_chroma) begin
      if (seq_chroma_index[0]) begin
        seq_na = 6'(seq_cr ? total_cr[seq_chroma_index-2'd1] : total_cb[seq_chroma_index-2'd1]);
      end else begin
        seq_na = 6'(seq_cr ? left.total_cr[seq_chroma_index[1]] : left.total_cb[seq_chroma_index[1]]);
        seq_avail_a = left_avail;
      end
      if (seq_chroma_index[1]) begin
        seq_nb = 6'(seq_cr ? total_cr[seq_chroma_index-2'd2] : total_cb[seq_chroma_index-2'd2]);
      end else begin
        seq_nb = 6'(seq_cr ? top.total_cr[seq_chroma_index[0]] : top.total_cb[seq_chroma_index[0]]);
        seq_avail_b = top_avail;
      end
    end else begin
      if (seq_raster[1:0] != 2'd0) begin
        seq_na = 6'(total_luma[seq_raster-4'd1]);
      end else begin
        seq_na = 6'(left.total_luma[seq_raster[3:2]]);
        seq_avail_a = left_avail;
      end
      if (seq_raster[3:2] != 2'd0) begin
        seq_nb = 6'(total_luma[seq_raster-4'd4]);
      end else begin
        seq_nb = 6'(top.total_luma[seq_raster[1:0]]);
        seq_avail_b = top_avail;
      end
    end
    if (seq_avail_a && seq_avail_b) begin
      seq_nc = (seq_na + seq_nb + 6'd1) >> 1;
    end else if (seq_avail_a) begin
      seq_nc = seq_na;
    end else if (seq_avail_b) begin
      seq_nc = seq_nb;
    end else begin
      seq_nc = '0;
    end

    resid_req = '0;
    if ((seq_step == SEQ_CB_DC) || (seq_step == SEQ_CR_DC)) begin
      resid_req.token_table = 3'd4;
      resid_req.max_coef = 5'd4;
    end else begin
      if (seq_nc < 6'd2) begin
        resid_req.token_table = 3'd0;
      end else if (seq_nc < 6'd4) begin
        resid_req.token_table = 3'd1;
      end else if (seq_nc < 6'd8) begin
        resid_req.token_table = 3'd2;
      end else begin
        resid_req.token_table = 3'd3;
      end
      if (seq_chroma || ((mb_class == MB_I16X16) && (seq_step != SEQ_LUMA_DC))) begin
        resid_req.max_coef  = 5'd15;
        resid_req.start_one = 1'b1;
      end else begin
        resid_req.max_coef = 5'd16;
      end
      resid_req.eight = transform_8x8 && !seq_chroma && (seq_step != SEQ_LUMA_DC);
      resid_req.interleave = seq_block[1:0];
    end

    {block_cat, cbf_inc} = block_context(seq_step, seq_step, 1'b0);

    if (seq_step == SEQ_LUMA_DC) begin
      handoff_block = BLK_LUMA_DC;
    end else if (seq_step <= 5'd16) begin
      handoff_block = transform_8x8 ? {2'b00, seq_block[3:2], 2'b00} : {2'b00, seq_block[3:0]};
    end else if (seq_step == SEQ_CB_DC) begin
      handoff_block = BLK_CB_DC;
    end else if (seq_step == SEQ_CR_DC) begin
      handoff_block = BLK_CR_DC;
    end else begin
      handoff_block = (seq_cr ? BLK_CR_AC : BLK_CB_AC) + 6'(seq_chroma_index);
    end
    if ((seq_step == SEQ_CB_DC) || (seq_step == SEQ_CR_DC)) begin
      handoff_scan = SCAN_CHROMA_DC;
    end else if (resid_req.eight) begin
      handoff_scan = SCAN_8X8;
    end else begin
      handoff_scan = SCAN_4X4;
    end
  end

endmodule
