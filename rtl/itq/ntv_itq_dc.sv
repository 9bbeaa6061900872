// DC transforms and scaling
module ntv_itq_dc
  import ntv_pkg::*;
  import ntv_itq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input coef_t [15:0] luma_coef,
    input coef_t [3:0] cb_coef,
    input coef_t [3:0] cr_coef,
    input qp_div_t luma_div,
    input qp_mod_t luma_mod,
    input qp_div_t cb_div,
    input qp_mod_t cb_mod,
    input qp_div_t cr_div,
    input qp_mod_t cr_mod,
    input weight_t luma_weight,
    input weight_t cb_weight,
    input weight_t cr_weight,
    output logic done,
    output dq_t [15:0] luma_dc,
    output dq_t [3:0] cb_dc,
    output dq_t [3:0] cr_dc
);

  localparam int unsigned SUM_W = COEF_W + 4;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic hadamard_valid;
  sum_t [15:0] luma_f;
  sum_t [3:0] cb_f;
  sum_t [3:0] cr_f;
  scale_t luma_scale;
  scale_t cb_scale;
  scale_t cr_scale;
  sum_t [15:0] luma_rows;
  sum_t [15:0] luma_next;
  sum_t [3:0] cb_next;
  sum_t [3:0] cr_next;

  // Transform luma DC columns, then rows
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      sum_t c0;
      sum_t c1;
      sum_t c2;
      sum_t c3;
      c0 = sum_t'(luma_coef[j]);
      c1 = sum_t'(luma_coef[4+j]);
      c2 = sum_t'(luma_coef[8+j]);
      c3 = sum_t'(luma_coef[12+j]);
      luma_rows[j] = c0 + c1 + c2 + c3;
      luma_rows[4+j] = c0 + c1 - c2 - c3;
      luma_rows[8+j] = c0 - c1 - c2 + c3;
      luma_rows[12+j] = c0 - c1 + c2 - c3;
    end
    for (int i = 0; i < 4; i++) begin
      sum_t t0;
      sum_t t1;
      sum_t t2;
      sum_t t3;
      t0 = luma_rows[i*4];
      t1 = luma_rows[i*4+1];
      t2 = luma_rows[i*4+2];
      t3 = luma_rows[i*4+3];
      luma_next[i*4] = t0 + t1 + t2 + t3;
      luma_next[i*4+1] = t0 + t1 - t2 - t3;
      luma_next[i*4+2] = t0 - t1 - t2 + t3;
      luma_next[i*4+3] = t0 - t1 + t2 - t3;
    end
  end

  // Transform both chroma DC blocks
  always_comb begin
    cb_next[0] = sum_t'(cb_coef[0]) + sum_t'(cb_coef[1]) + sum_t'(cb_coef[2]) + sum_t'(cb_coef[3]);
    cb_next[1] = sum_t'(cb_coef[0]) - sum_t'(cb_coef[1]) + sum_t'(cb_coef[2]) - sum_t'(cb_coef[3]);
    cb_next[2] = sum_t'(cb_coef[0]) + sum_t'(cb_coef[1]) - sum_t'(cb_coef[2]) - sum_t'(cb_coef[3]);
    cb_next[3] = sum_t'(cb_coef[0]) - sum_t'(cb_coef[1]) - sum_t'(cb_coef[2]) + sum_t'(cb_coef[3]);
    cr_next[0] = sum_t'(cr_coef[0]) + sum_t'(cr_coef[1]) + sum_t'(cr_coef[2]) + sum_t'(cr_coef[3]);
    cr_next[1] = sum_t'(cr_coef[0]) - sum_t'(cr_coef[1]) + sum_t'(cr_coef[2]) - sum_t'(cr_coef[3]);
    cr_next[2] = sum_t'(cr_coef[0]) + sum_t'(cr_coef[1]) - sum_t'(cr_coef[2]) - sum_t'(cr_coef[3]);
    cr_next[3] = sum_t'(cr_coef[0]) - sum_t'(cr_coef[1]) - sum_t'(cr_coef[2]) + sum_t'(cr_coef[3]);
  end

  // Register transforms and level scales
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hadamard_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      hadamard_valid <= start;
      done <= hadamard_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      luma_f <= luma_next;
      cb_f <= cb_next;
      cr_f <= cr_next;
      luma_scale <= scale_t'(luma_weight) * scale_t'(norm_4x4(luma_mod, 1'b0, 1'b0));
      cb_scale <= scale_t'(cb_weight) * scale_t'(norm_4x4(cb_mod, 1'b0, 1'b0));
      cr_scale <= scale_t'(cr_weight) * scale_t'(norm_4x4(cr_mod, 1'b0, 1'b0));
    end
  end

  // Scale luma DC like an 8x8 coefficient, chroma DC with a shift by five
  always_ff @(posedge clk) begin
    if (hadamard_valid) begin
      for (int k = 0; k < 16; k++) begin
        dc_wide_t product;
        product = dc_wide_t'(luma_f[k]) * $signed({1'b0, luma_scale});
        if (luma_div >= 4'd6) begin
          luma_dc[k] <= dq_t'(product <<< (luma_div - 4'd6));
        end else begin
          luma_dc[k] <= dq_t'((product + (dc_wide_t'(1) <<< (4'd5 - luma_div))) >>> (4'd6 - luma_div));
        end
      end
      for (int k = 0; k < 4; k++) begin
        dc_wide_t cb_product;
        dc_wide_t cr_product;
        cb_product = dc_wide_t'(cb_f[k]) * $signed({1'b0, cb_scale});
        cr_product = dc_wide_t'(cr_f[k]) * $signed({1'b0, cr_scale});
        cb_dc[k] <= dq_t'((cb_product <<< cb_div) >>> 5);
        cr_dc[k] <= dq_t'((cr_product <<< cr_div) >>> 5);
      end
    end
  end

endmodule
