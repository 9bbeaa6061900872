// Test plan covergroups at reconstruction
module ntv_cov_groups
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if sync,
    ntv_recbc_if recbc
);

  localparam int unsigned RECON_STEP = 5;

  // Picture structures and entropy coders of the crosses
  localparam int unsigned STRUCT_FRAME = 0;
  localparam int unsigned STRUCT_FIELD = 1;
  localparam int unsigned STRUCT_MBAFF = 2;

  // Slice parameters per slice slot, from word 0 of each slice record
  slice_rec_t [SLICE_SLOTS-1:0] slices;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slices <= '0;
    end else if (recbc.valid && (recbc.kind == BC_SLICE) && (recbc.index == '0)) begin
      slices[recbc.slice_slot] <= slice_rec_t'(recbc.data);
    end
  end

  // Macroblock at reconstruction with its picture and slice
  logic step_taken;
  mb_ctrl_t ctrl;
  mb_rec_t mb;
  slice_rec_t slice;
  int unsigned pic_structure;
  bit slice_cabac;

  assign step_taken = rst_n && sync.intra_pulse && sync.step_valid[RECON_STEP];
  assign ctrl = sync.step_ctrl[RECON_STEP];
  assign mb = ctrl.rec;
  assign slice = slices[ctrl.slice_slot];
  assign pic_structure = sync.pic.mbaff ? STRUCT_MBAFF :
      ((sync.pic.structure != FIELD_FRAME) ? STRUCT_FIELD : STRUCT_FRAME);
  assign slice_cabac = slice.cabac;

  // Macroblock types of I slices
  covergroup cg_mb_i with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_type: coverpoint kind {
      bins i_4x4 = {0}; bins i_8x8 = {1}; bins i_16x16 = {2}; bins i_pcm = {3};
    }
    x_type: cross cp_structure, cp_coder, cp_type;
  endgroup

  // Macroblock types of P slices; P_8x8ref0 is recorded as P_8x8
  covergroup cg_mb_p with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_type: coverpoint kind {
      bins p_skip = {0};
      bins p_16x16 = {1};
      bins p_16x8 = {2};
      bins p_8x16 = {3};
      bins p_8x8 = {4};
      bins i_nxn = {5};
      bins i_16x16 = {6};
      bins i_pcm = {7};
    }
    x_type: cross cp_structure, cp_coder, cp_type;
  endgroup

  // Macroblock types of B slices, with the prediction of each partition
  covergroup cg_mb_b with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_type: coverpoint kind {
      bins b_skip = {0};
      bins b_direct_16x16 = {1};
      bins b_l0_16x16 = {2};
      bins b_l1_16x16 = {3};
      bins b_bi_16x16 = {4};
      bins b_l0_l0_16x8 = {5};
      bins b_l0_l1_16x8 = {6};
      bins b_l0_bi_16x8 = {7};
      bins b_l1_l0_16x8 = {8};
      bins b_l1_l1_16x8 = {9};
      bins b_l1_bi_16x8 = {10};
      bins b_bi_l0_16x8 = {11};
      bins b_bi_l1_16x8 = {12};
      bins b_bi_bi_16x8 = {13};
      bins b_l0_l0_8x16 = {14};
      bins b_l0_l1_8x16 = {15};
      bins b_l0_bi_8x16 = {16};
      bins b_l1_l0_8x16 = {17};
      bins b_l1_l1_8x16 = {18};
      bins b_l1_bi_8x16 = {19};
      bins b_bi_l0_8x16 = {20};
      bins b_bi_l1_8x16 = {21};
      bins b_bi_bi_8x16 = {22};
      bins b_8x8 = {23};
      bins i_nxn = {24};
      bins i_16x16 = {25};
      bins i_pcm = {26};
    }
    x_type: cross cp_structure, cp_coder, cp_type;
  endgroup

  // Sub-macroblock types, one sample per 8x8 block of a P_8x8 or B_8x8 macroblock
  covergroup cg_sub with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_type: coverpoint kind {
      bins p_8x8 = {0};
      bins p_8x4 = {1};
      bins p_4x8 = {2};
      bins p_4x4 = {3};
      bins b_direct_8x8 = {4};
      bins b_l0_8x8 = {5};
      bins b_l0_8x4 = {6};
      bins b_l0_4x8 = {7};
      bins b_l0_4x4 = {8};
      bins b_l1_8x8 = {9};
      bins b_l1_8x4 = {10};
      bins b_l1_4x8 = {11};
      bins b_l1_4x4 = {12};
      bins b_bi_8x8 = {13};
      bins b_bi_8x4 = {14};
      bins b_bi_4x8 = {15};
      bins b_bi_4x4 = {16};
    }
    x_type: cross cp_structure, cp_coder, cp_type;
  endgroup

  // Transform size of macroblocks that carry transform_size_8x8_flag or imply it
  covergroup cg_transform with function sample (
      int unsigned structure, bit cabac, bit intra, bit transform_8x8
  );
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_pred: coverpoint intra {bins inter = {0}; bins intra = {1};}
    cp_size: coverpoint transform_8x8 {bins t_4x4 = {0}; bins t_8x8 = {1};}
    x_size: cross cp_structure, cp_coder, cp_pred, cp_size;
  endgroup

  // Intra prediction modes per block size; one sample per block
  covergroup cg_intra with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_mode: coverpoint kind {
      bins i4_vertical = {0};
      bins i4_horizontal = {1};
      bins i4_dc = {2};
      bins i4_diagonal_down_left = {3};
      bins i4_diagonal_down_right = {4};
      bins i4_vertical_right = {5};
      bins i4_horizontal_down = {6};
      bins i4_vertical_left = {7};
      bins i4_horizontal_up = {8};
      bins i8_vertical = {16};
      bins i8_horizontal = {17};
      bins i8_dc = {18};
      bins i8_diagonal_down_left = {19};
      bins i8_diagonal_down_right = {20};
      bins i8_vertical_right = {21};
      bins i8_horizontal_down = {22};
      bins i8_vertical_left = {23};
      bins i8_horizontal_up = {24};
      bins i16_vertical = {32};
      bins i16_horizontal = {33};
      bins i16_dc = {34};
      bins i16_plane = {35};
      bins chroma_dc = {48};
      bins chroma_horizontal = {49};
      bins chroma_vertical = {50};
      bins chroma_plane = {51};
    }
    x_mode: cross cp_structure, cp_coder, cp_mode;
  endgroup

  // Reference indices of partitioned macroblocks, per list and 8x8 block
  covergroup cg_ref with function sample (
      int unsigned structure, bit cabac, bit list, int unsigned ref_idx
  );
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_list: coverpoint list {bins l0 = {0}; bins l1 = {1};}
    cp_ref: coverpoint ref_idx {
      bins r_0 = {0};
      bins r_1 = {1};
      bins r_2_3 = {[2 : 3]};
      bins r_4_15 = {[4 : 15]};
      bins r_16_31 = {[16 : 31]};
    }
    x_ref: cross cp_structure, cp_coder, cp_list, cp_ref;
  endgroup

  // Direct prediction per kind of direct macroblock or sub-macroblock
  covergroup cg_direct with function sample (
      int unsigned structure, bit cabac, int unsigned kind, bit spatial
  );
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_kind: coverpoint kind {
      bins b_skip = {0}; bins b_direct_16x16 = {1}; bins b_direct_8x8 = {2};
    }
    cp_mode: coverpoint spatial {bins temporal = {0}; bins spatial = {1};}
    x_mode: cross cp_structure, cp_coder, cp_kind, cp_mode;
  endgroup

  // Weighted prediction mode of inter macroblocks
  covergroup cg_weight with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_mode: coverpoint kind {
      bins p_default = {0};
      bins p_explicit = {1};
      bins b_default = {2};
      bins b_explicit = {3};
      bins b_implicit = {4};
    }
    x_mode: cross cp_structure, cp_coder, cp_mode;
  endgroup

  // Concealed macroblocks; the coder is that of the latest slice of the picture
  covergroup cg_conceal with function sample (int unsigned structure, bit cabac, int unsigned kind);
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_kind: coverpoint kind {bins temporal = {1}; bins spatial = {2};}
    x_kind: cross cp_structure, cp_coder, cp_kind;
  endgroup

  cg_mb_i mb_i = new;
  cg_mb_p mb_p = new;
  cg_mb_b mb_b = new;
  cg_sub sub = new;
  cg_transform transform = new;
  cg_intra intra = new;
  cg_ref refs = new;
  cg_direct direct = new;
  cg_weight weight = new;
  cg_conceal conceal = new;

  // Prediction of a partition as 0 for list 0, 1 for list 1 and 2 for both
  function automatic int unsigned pred_code(input logic [1:0] pred);
    int unsigned code;
    code = 0;
    if (pred == PRED_L1) code = 1;
    if (pred == PRED_BI) code = 2;
    return code;
  endfunction

  function automatic int unsigned shape_code(input logic [1:0] shape);
    int unsigned code;
    code = 32'(shape);
    return code;
  endfunction

  // Lists that the prediction of an 8x8 block uses
  function automatic logic [1:0] lists_of(input logic [1:0] pred);
    logic [1:0] lists;
    lists = 2'b00;
    if (pred == PRED_L0 || pred == PRED_BI) lists[0] = 1'b1;
    if (pred == PRED_L1 || pred == PRED_BI) lists[1] = 1'b1;
    return lists;
  endfunction

  function automatic logic [1:0] block_pred(input mb_rec_t rec, input int block);
    logic [1:0] pred;
    case (rec.part)
      PART_16X16: pred = rec.part_pred[0];
      PART_16X8: pred = rec.part_pred[block/2];
      PART_8X16: pred = rec.part_pred[block%2];
      default: pred = rec.sub_pred[block];
    endcase
    return pred;
  endfunction

  // Sample each macroblock
  always @(posedge clk) begin
    if (step_taken && (ctrl.conceal != CONCEAL_NONE)) begin
      conceal.sample(pic_structure, slice_cabac, 32'(ctrl.conceal));
    end
    if (step_taken && (ctrl.conceal == CONCEAL_NONE)) begin
      bit intra_class;
      intra_class = (mb.mb_class == MB_I4X4) || (mb.mb_class == MB_I8X8) ||
          (mb.mb_class == MB_I16X16) || (mb.mb_class == MB_IPCM);

      // Macroblock type
      case (slice.slice_type)
        SLICE_I: begin
          case (mb.mb_class)
            MB_I4X4:   mb_i.sample(pic_structure, slice_cabac, 0);
            MB_I8X8:   mb_i.sample(pic_structure, slice_cabac, 1);
            MB_I16X16: mb_i.sample(pic_structure, slice_cabac, 2);
            MB_IPCM:   mb_i.sample(pic_structure, slice_cabac, 3);
            default:   ;
          endcase
        end
        SLICE_P: begin
          case (mb.mb_class)
            MB_P_SKIP: mb_p.sample(pic_structure, slice_cabac, 0);
            MB_INTER: mb_p.sample(pic_structure, slice_cabac, 1 + shape_code(mb.part));
            MB_I4X4, MB_I8X8: mb_p.sample(pic_structure, slice_cabac, 5);
            MB_I16X16: mb_p.sample(pic_structure, slice_cabac, 6);
            MB_IPCM: mb_p.sample(pic_structure, slice_cabac, 7);
            default: ;
          endcase
        end
        SLICE_B: begin
          case (mb.mb_class)
            MB_B_SKIP: mb_b.sample(pic_structure, slice_cabac, 0);
            MB_B_DIRECT: mb_b.sample(pic_structure, slice_cabac, 1);
            MB_INTER: begin
              case (mb.part)
                PART_16X16: mb_b.sample(pic_structure, slice_cabac, 2 + pred_code(mb.part_pred[0]));
                PART_16X8:
                mb_b.sample(pic_structure, slice_cabac, 5 + 3 * pred_code(mb.part_pred[0]
                            ) + pred_code(mb.part_pred[1]));
                PART_8X16:
                mb_b.sample(pic_structure, slice_cabac, 14 + 3 * pred_code(mb.part_pred[0]
                            ) + pred_code(mb.part_pred[1]));
                default: mb_b.sample(pic_structure, slice_cabac, 23);
              endcase
            end
            MB_I4X4, MB_I8X8: mb_b.sample(pic_structure, slice_cabac, 24);
            MB_I16X16: mb_b.sample(pic_structure, slice_cabac, 25);
            MB_IPCM: mb_b.sample(pic_structure, slice_cabac, 26);
            default: ;
          endcase
        end
        default: ;
      endcase

      // Sub-macroblock types and the reference indices sent for each 8x8 block
      if (mb.mb_class == MB_INTER) begin
        for (int block = 0; block < 4; block++) begin
          logic [1:0] pred;
          logic [1:0] lists;
          pred  = block_pred(mb, block);
          lists = lists_of(pred);
          if (mb.part == PART_8X8) begin
            if (slice.slice_type == SLICE_P) begin
              sub.sample(pic_structure, slice_cabac, shape_code(mb.sub_part[block]));
            end else if (pred == PRED_DIRECT) begin
              sub.sample(pic_structure, slice_cabac, 4);
              direct.sample(pic_structure, slice_cabac, 2, slice.direct_spatial);
            end else begin
              sub.sample(pic_structure, slice_cabac, 5 + 4 * pred_code(pred) + shape_code(
                         mb.sub_part[block]));
            end
          end
          for (int list = 0; list < 2; list++) begin
            if (lists[list])
              refs.sample(pic_structure, slice_cabac, list[0], 32'(mb.ref_idx[list][block]));
          end
        end
      end

      // Direct macroblocks
      if (mb.mb_class == MB_B_SKIP)
        direct.sample(pic_structure, slice_cabac, 0, slice.direct_spatial);
      if (mb.mb_class == MB_B_DIRECT)
        direct.sample(pic_structure, slice_cabac, 1, slice.direct_spatial);

      // Weighted prediction
      if (!intra_class) begin
        if (slice.slice_type == SLICE_P) begin
          weight.sample(pic_structure, slice_cabac, slice.weighted_pred ? 1 : 0);
        end else if (slice.slice_type == SLICE_B) begin
          weight.sample(pic_structure, slice_cabac, 2 + 32'(slice.weighted_bipred_idc));
        end
      end

      // Transform size where the macroblock has a choice or an 8x8 intra mode
      if ((mb.mb_class == MB_I4X4) || (mb.mb_class == MB_I8X8)) begin
        transform.sample(pic_structure, slice_cabac, 1'b1, mb.mb_class == MB_I8X8);
      end else if (((mb.mb_class == MB_INTER) || (mb.mb_class == MB_B_DIRECT)) &&
                   (mb.cbp[3:0] != '0)) begin
        transform.sample(pic_structure, slice_cabac, 1'b0, mb.transform_8x8);
      end

      // Intra modes per block size, and the chroma mode
      if (mb.mb_class == MB_I4X4) begin
        for (int block = 0; block < 16; block++) begin
          intra.sample(pic_structure, slice_cabac, 32'(mb.intra_modes[block]));
        end
      end
      // An 8x8 mode stands in all four of its 4x4 entries, so each is counted four times
      if (mb.mb_class == MB_I8X8) begin
        for (int block = 0; block < 16; block++) begin
          intra.sample(pic_structure, slice_cabac, 16 + 32'(mb.intra_modes[block]));
        end
      end
      if (mb.mb_class == MB_I16X16)
        intra.sample(pic_structure, slice_cabac, 32 + 32'(mb.intra16_mode));
      if ((mb.mb_class != MB_IPCM) && intra_class && (sync.pic.chroma_format != 2'd0)) begin
        intra.sample(pic_structure, slice_cabac, 48 + 32'(mb.intra_chroma_mode));
      end
    end
  end

endmodule
