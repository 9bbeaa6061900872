// DC transforms
module ntv_itq_dc
  import ntv_pkg::*;
  import ntv_itq_pkg::*;
(
    input logic clk,
    input logic start,
    input coef_t [15:0] luma_coef,
    input coef_t [3:0] cb_coef,
    input coef_t [3:0] cr_coef,
    output dq_t [15:0] luma_f,
    output dq_t [3:0] cb_f,
    output dq_t [3:0] cr_f
);

  localparam int unsigned SUM_W = COEF_W + 4;

  typedef logic signed [SUM_W-1:0] sum_t;

  sum_t [15:0] luma_rows;
  sum_t [15:0] luma_next;
  sum_t [ 3:0] cb_next;
  sum_t [ 3:0] cr_next;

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

  // Register the transforms; the 4x4 pipeline scales them
  always_ff @(posedge clk) begin
    if (start) begin
      luma_f <= luma_next;
      cb_f   <= cb_next;
      cr_f   <= cr_next;
    end
  end

endmodule
