// Partition geometry of a 4x4 block
module ntv_mvp_part
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
(
    input mb_rec_t rec,
    input logic [3:0] walk_block,
    output logic part_start,
    output logic [2:0] part_x4,
    output logic [2:0] part_y4,
    output logic [2:0] part_w4,
    output logic [1:0] part_pred,
    output shape_e part_shape,
    output logic [15:0] part_mask
);

  logic [2:0] part_h4;
  logic [3:0] walk_raster;
  logic [1:0] blk_x4;
  logic [1:0] blk_y4;
  logic [1:0] quad;

  assign walk_raster = raster_of_block(walk_block);
  assign blk_x4 = walk_raster[1:0];
  assign blk_y4 = walk_raster[3:2];
  assign quad = walk_block[3:2];

  // Partition holding the block
  always_comb begin
    part_start = 1'b0;
    part_x4 = 3'(blk_x4);
    part_y4 = 3'(blk_y4);
    part_w4 = 3'd1;
    part_h4 = 3'd1;
    part_pred = rec.sub_pred[quad];
    part_shape = SHAPE_MEDIAN;
    if (rec.mb_class == MB_P_SKIP) begin
      part_start = (walk_block == '0);
      part_x4 = '0;
      part_y4 = '0;
      part_w4 = 3'd4;
      part_h4 = 3'd4;
      part_pred = PRED_L0;
      part_shape = SHAPE_SKIP;
    end else begin
      case (rec.part)
        PART_16X16: begin
          part_start = (walk_block == '0);
          part_x4 = '0;
          part_y4 = '0;
          part_w4 = 3'd4;
          part_h4 = 3'd4;
          part_pred = rec.part_pred[0];
        end
        PART_16X8: begin
          part_start = (walk_block == 4'd0) || (walk_block == 4'd8);
          part_x4 = '0;
          part_y4 = 3'({blk_y4[1], 1'b0});
          part_w4 = 3'd4;
          part_h4 = 3'd2;
          part_pred = rec.part_pred[blk_y4[1]];
          part_shape = blk_y4[1] ? SHAPE_16X8_BOTTOM : SHAPE_16X8_TOP;
        end
        PART_8X16: begin
          part_start = (walk_block == 4'd0) || (walk_block == 4'd4);
          part_x4 = 3'({blk_x4[1], 1'b0});
          part_y4 = '0;
          part_w4 = 3'd2;
          part_h4 = 3'd4;
          part_pred = rec.part_pred[blk_x4[1]];
          part_shape = blk_x4[1] ? SHAPE_8X16_RIGHT : SHAPE_8X16_LEFT;
        end
        default: begin
          case (rec.sub_part[quad])
            SUB_8X8: begin
              part_start = (walk_block[1:0] == 2'd0);
              part_x4 = 3'({blk_x4[1], 1'b0});
              part_y4 = 3'({blk_y4[1], 1'b0});
              part_w4 = 3'd2;
              part_h4 = 3'd2;
            end
            SUB_8X4: begin
              part_start = !walk_block[0];
              part_x4 = 3'({blk_x4[1], 1'b0});
              part_w4 = 3'd2;
            end
            SUB_4X8: begin
              part_start = !walk_block[1];
              part_y4 = 3'({blk_y4[1], 1'b0});
              part_h4 = 3'd2;
            end
            default: begin
              part_start = 1'b1;
            end
          endcase
        end
      endcase
    end
  end

  // Blocks the partition covers
  always_comb begin
    part_mask = '0;
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        if (3'(x) >= part_x4 && 3'(x) < part_x4 + part_w4 && 3'(y) >= part_y4
            && 3'(y) < part_y4 + part_h4) begin
          part_mask[4*y+x] = 1'b1;
        end
      end
    end
  end

  // Other record fields are used elsewhere
  logic unused;
  assign unused = ^rec;

endmodule
