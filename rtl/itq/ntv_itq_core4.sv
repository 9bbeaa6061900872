// 4x4 dequantization and inverse transform
module ntv_itq_core4
  import ntv_pkg::*;
  import ntv_itq_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input coef_t [15:0] in_coef,
    input weight_t [15:0] in_weight,
    input qp_div_t in_div,
    input qp_mod_t in_mod,
    input logic in_has_dc,
    input dq_t in_dc,
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output res_t [15:0] out_res
);

  localparam int unsigned STAGES = 5;

  logic [STAGES-1:0] valid;
  logic [STAGES-1:0][TAG_W-1:0] tag;

  // Stage 1
  coef_t [15:0] s1_coef;
  scale_t [15:0] s1_scale;
  qp_div_t s1_div;
  logic s1_has_dc;
  dq_t s1_dc;

  // Stage 2
  prod_t [15:0] s2_product;
  qp_div_t s2_div;
  logic s2_has_dc;
  dq_t s2_dc;

  // Stage 3 to 5
  logic [3:0][3:0][DQ_W-1:0] s3_scaled;
  logic [3:0][3:0][DQ_W-1:0] s4_rows;
  logic [3:0][3:0][DQ_W-1:0] row_next;
  logic [3:0][3:0][DQ_W-1:0] column_next;

  // Advance valid and tag
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag <= {tag[STAGES-2:0], in_tag};
  end

  // Form level scales
  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_coef <= in_coef;
      for (int k = 0; k < 16; k++) begin
        s1_scale[k] <= scale_t'(in_weight[k]) * scale_t'(norm_4x4(in_mod, k[2], k[0]));
      end
      s1_div <= in_div;
      s1_has_dc <= in_has_dc;
      s1_dc <= in_dc;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (valid[0]) begin
      for (int k = 0; k < 16; k++) begin
        s2_product[k] <= prod_t'($signed(s1_coef[k])) * $signed({1'b0, s1_scale[k]});
      end
      s2_div <= s1_div;
      s2_has_dc <= s1_has_dc;
      s2_dc <= s1_dc;
    end
  end

  // Round and place the DC
  always_ff @(posedge clk) begin
    if (valid[1]) begin
      for (int k = 0; k < 16; k++) begin
        s3_scaled[k/4][k%4] <= scale_4x4(s2_product[k], s2_div);
      end
      if (s2_has_dc) begin
        s3_scaled[0][0] <= s2_dc;
      end
    end
  end

  // Transform rows
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      row_next[i] = idct4(s3_scaled[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid[2]) begin
      s4_rows <= row_next;
    end
  end

  // Transform columns
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      logic [3:0][DQ_W-1:0] column;
      logic [3:0][DQ_W-1:0] result;
      for (int i = 0; i < 4; i++) begin
        column[i] = s4_rows[i][j];
      end
      result = idct4(column);
      for (int i = 0; i < 4; i++) begin
        column_next[i][j] = result[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid[3]) begin
      for (int k = 0; k < 16; k++) begin
        out_res[k] <= round6(column_next[k/4][k%4]);
      end
    end
  end

  assign out_valid = valid[4];
  assign out_tag   = tag[4];

endmodule
