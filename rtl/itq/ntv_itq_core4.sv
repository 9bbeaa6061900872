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
    input core4_kind_e in_kind,
    input dq_t [15:0] in_coef,
    input weight_t [15:0] in_weight,
    input qp_div_t in_div,
    input qp_mod_t in_mod,
    input logic in_has_dc,
    output logic [TAG_W-1:0] dc_tag,
    input dq_t dc_value,
    output logic scaled_valid,
    output logic [TAG_W-1:0] scaled_tag,
    output core4_kind_e scaled_kind,
    output dq_t [15:0] scaled,
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output res_t [15:0] out_res
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned WIDE_W = DQ_W + SCALE_W + 1;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic [STAGES-1:0] valid;
  logic [STAGES-1:0][TAG_W-1:0] tag;
  core4_kind_e [STAGES-1:0] kind;

  // Stage 1
  dq_t [15:0] s1_coef;
  scale_t [15:0] s1_scale;
  qp_div_t s1_div;
  logic s1_has_dc;

  // Stage 2
  wide_t [15:0] s2_product;
  qp_div_t s2_div;
  logic s2_has_dc;

  // Stage 3 to 5
  logic [3:0][3:0][DQ_W-1:0] s3_scaled;
  logic [3:0][3:0][DQ_W-1:0] s4_rows;
  logic [3:0][3:0][DQ_W-1:0] row_next;
  logic [3:0][3:0][DQ_W-1:0] column_next;

  // Scale a product: 4x4 rule, luma DC rule, or chroma DC times 2^div / 32
  function automatic dq_t scale_wide(input wide_t product, input qp_div_t div,
                                     input core4_kind_e block_kind);
    case (block_kind)
      KIND_LUMA_DC: begin
        if (div >= 4'd6) begin
          return dq_t'(product <<< (div - 4'd6));
        end
        return dq_t'((product + (wide_t'(1) <<< (4'd5 - div))) >>> (4'd6 - div));
      end
      KIND_CHROMA_DC: begin
        if (div >= 4'd5) begin
          return dq_t'(product <<< (div - 4'd5));
        end
        return dq_t'(product >>> (4'd5 - div));
      end
      default: begin
        if (div >= 4'd4) begin
          return dq_t'(product <<< (div - 4'd4));
        end
        return dq_t'((product + (wide_t'(1) <<< (4'd3 - div))) >>> (4'd4 - div));
      end
    endcase
  endfunction

  // Advance valid and tag
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag  <= {tag[STAGES-2:0], in_tag};
    kind <= {kind[STAGES-2:0], in_kind};
  end

  // Form level scales; every lane of a DC block takes the scale of position 0
  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_coef <= in_coef;
      for (int k = 0; k < 16; k++) begin
        logic row_odd;
        logic col_odd;
        row_odd = in_kind == KIND_BLOCK && k[2];
        col_odd = in_kind == KIND_BLOCK && k[0];
        s1_scale[k] <= scale_t'(in_weight[k]) * scale_t'(norm_4x4(in_mod, row_odd, col_odd));
      end
      s1_div <= in_div;
      s1_has_dc <= in_has_dc;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (valid[0]) begin
      for (int k = 0; k < 16; k++) begin
        s2_product[k] <= wide_t'($signed(s1_coef[k])) * $signed({1'b0, s1_scale[k]});
      end
      s2_div <= s1_div;
      s2_has_dc <= s1_has_dc;
    end
  end

  // Round by the rule of the block kind and place the DC, which is looked up by tag here
  assign dc_tag = tag[1];

  always_ff @(posedge clk) begin
    if (valid[1]) begin
      for (int k = 0; k < 16; k++) begin
        s3_scaled[k/4][k%4] <= scale_wide(s2_product[k], s2_div, kind[1]);
      end
      if (s2_has_dc) begin
        s3_scaled[0][0] <= dc_value;
      end
    end
  end

  // Hand DC blocks back after scaling
  assign scaled_valid = valid[2] && kind[2] != KIND_BLOCK;
  assign scaled_tag   = tag[2];
  assign scaled_kind  = kind[2];

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      scaled[k] = s3_scaled[k/4][k%4];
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

  assign out_valid = valid[4] && kind[4] == KIND_BLOCK;
  assign out_tag   = tag[4];

endmodule
