// 8x8 dequantization and inverse transform
module ntv_itq_core8
  import ntv_pkg::*;
  import ntv_itq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic [1:0] in_block,
    input logic [1:0] in_pair,
    input coef_t [1:0][7:0] in_coef,
    input weight_t [1:0][7:0] in_weight,
    input qp_div_t in_div,
    input qp_mod_t in_mod,
    output logic out_valid,
    output logic [1:0] out_block,
    output logic [1:0] out_pair,
    output res_t [1:0][7:0] out_res
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned TAG_W = 4;

  logic [STAGES-1:0] valid;
  logic [STAGES-1:0][TAG_W-1:0] tag;

  coef_t [1:0][7:0] s1_coef;
  scale_t [1:0][7:0] s1_scale;
  qp_div_t s1_div;
  prod_t [1:0][7:0] s2_product;
  qp_div_t s2_div;
  logic [1:0][7:0][DQ_W-1:0] s3_scaled;
  logic [1:0][7:0][DQ_W-1:0] row_result;

  // Row results of two blocks, so one block's columns overlap the next block's rows
  logic [1:0][7:0][7:0][DQ_W-1:0] transpose;

  // Column pass, two columns per cycle
  logic column_active;
  logic [1:0] column_block;
  logic [1:0] column_pair;
  logic [1:0][7:0][DQ_W-1:0] column_data;
  logic [1:0][7:0][DQ_W-1:0] column_result;
  logic row_write;
  logic [1:0] row_block;
  logic [1:0] row_pair;

  assign row_write = valid[STAGES-1];
  assign row_block = tag[STAGES-1][3:2];
  assign row_pair  = tag[STAGES-1][1:0];

  // Advance valid and tag
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag <= {tag[STAGES-2:0], {in_block, in_pair}};
  end

  // Form level scales of two rows
  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_coef <= in_coef;
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < 8; k++) begin
          s1_scale[h][k] <= scale_t'(in_weight[h][k]) *
              scale_t'(norm_8x8(in_mod, {in_pair[0], 1'(h)}, 2'(k)));
        end
      end
      s1_div <= in_div;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (valid[0]) begin
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < 8; k++) begin
          s2_product[h][k] <= prod_t'($signed(s1_coef[h][k])) * $signed({1'b0, s1_scale[h][k]});
        end
      end
      s2_div <= s1_div;
    end
  end

  // Round
  always_ff @(posedge clk) begin
    if (valid[1]) begin
      for (int h = 0; h < 2; h++) begin
        for (int k = 0; k < 8; k++) begin
          s3_scaled[h][k] <= scale_8x8(s2_product[h][k], s2_div);
        end
      end
    end
  end

  // Transform both rows into the transpose store
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      row_result[h] = idct8(s3_scaled[h]);
    end
  end

  always_ff @(posedge clk) begin
    if (row_write) begin
      transpose[row_block[0]][{row_pair, 1'b0}] <= row_result[0];
      transpose[row_block[0]][{row_pair, 1'b1}] <= row_result[1];
    end
  end

  // Start the columns once the last rows of a block are stored
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      column_active <= 1'b0;
      column_block  <= '0;
      column_pair   <= '0;
    end else if (row_write && row_pair == 2'd3) begin
      column_active <= 1'b1;
      column_block  <= row_block;
      column_pair   <= '0;
    end else if (column_active) begin
      column_pair <= column_pair + 2'd1;
      if (column_pair == 2'd3) begin
        column_active <= 1'b0;
      end
    end
  end

  // Transform two columns per cycle
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 8; i++) begin
        column_data[h][i] = transpose[column_block[0]][i][{column_pair, 1'(h)}];
      end
      column_result[h] = idct8(column_data[h]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= column_active;
    end
  end

  always_ff @(posedge clk) begin
    if (column_active) begin
      out_block <= column_block;
      out_pair  <= column_pair;
      for (int h = 0; h < 2; h++) begin
        for (int i = 0; i < 8; i++) begin
          out_res[h][i] <= round6(column_result[h][i]);
        end
      end
    end
  end

endmodule
