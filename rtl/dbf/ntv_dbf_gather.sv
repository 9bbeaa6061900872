// Gather one edge segment of four lines with its limits
module ntv_dbf_gather
  import ntv_pkg::*;
  import ntv_dbf_pkg::*;
(
    input logic [5:0] segment,
    input logic [19:0][19:0][7:0] win,
    input logic [1:0][11:0][11:0][7:0] winc,
    input logic [3:0][3:0][2:0] bs_v,
    input logic [3:0][3:0][2:0] bs_h,
    input logic monochrome,
    input qp_t cur_qp,
    input qp_t left_qp,
    input qp_t top_qp,
    input logic signed [4:0] cb_offset,
    input logic signed [4:0] cr_offset,
    input logic signed [3:0] alpha_offset,
    input logic signed [3:0] beta_offset,
    output logic chroma,
    output logic [3:0][7:0][7:0] lines,
    output logic [3:0][2:0] line_bs,
    output logic [7:0] alpha,
    output logic [4:0] beta,
    output index_t index_a_out
);

  // Gather one segment of four lines
  always_comb begin
    logic [1:0] edge_index;
    logic [1:0] seg;
    logic [2:0] j;
    logic chroma_cr;
    logic [3:0] chroma_edge;
    qp_t qp_p;
    qp_t qp_q;
    logic [6:0] average;
    logic signed [7:0] index_a;
    logic signed [7:0] index_b;
    logic signed [4:0] offset;
    logic signed [3:0] alpha_div2;
    logic signed [3:0] beta_div2;
    edge_index = segment[3:2];
    seg = segment[1:0];
    j = segment[2:0];
    offset = '0;
    chroma_cr = j[1];
    chroma_edge = j[2] ? 4'd4 : 4'd0;
    chroma = segment >= 6'd32;
    lines = '0;
    line_bs = '0;
    for (int i = 0; i < 4; i++) begin
      for (int k = 0; k < 8; k++) begin
        if (segment < 6'd16) begin
          lines[i][k] = win[4+4*seg+i][4*edge_index+k];
        end else if (segment < 6'd32) begin
          lines[i][k] = win[4*edge_index+k][4+4*seg+i];
        end else if (!segment[3]) begin
          lines[i][k] = winc[chroma_cr][4+4*j[0]+i][chroma_edge+4'(k)];
        end else begin
          lines[i][k] = winc[chroma_cr][chroma_edge+4'(k)][4+4*j[0]+i];
        end
      end
      if (segment < 6'd16) begin
        line_bs[i] = bs_v[edge_index][seg];
      end else if (segment < 6'd32) begin
        line_bs[i] = bs_h[edge_index][seg];
      end else if (!segment[3]) begin
        line_bs[i] = bs_v[{j[2], 1'b0}][{j[0], i[1]}];
      end else begin
        line_bs[i] = bs_h[{j[2], 1'b0}][{j[0], i[1]}];
      end
      if (chroma && monochrome) begin
        line_bs[i] = 3'd0;
      end
    end

    // Average QP across the edge
    qp_q = cur_qp;
    if (segment < 6'd16) begin
      qp_p = edge_index == 2'd0 ? left_qp : cur_qp;
    end else if (segment < 6'd32) begin
      qp_p = edge_index == 2'd0 ? top_qp : cur_qp;
    end else if (!segment[3]) begin
      qp_p = j[2] ? cur_qp : left_qp;
    end else begin
      qp_p = j[2] ? cur_qp : top_qp;
    end
    if (chroma) begin
      offset = chroma_cr ? cr_offset : cb_offset;
      qp_p   = ntv_itq_pkg::chroma_qp(qp_p, offset);
      qp_q   = ntv_itq_pkg::chroma_qp(qp_q, offset);
    end
    average = (7'(qp_p) + 7'(qp_q) + 7'd1) >> 1;
    alpha_div2 = alpha_offset;
    beta_div2 = beta_offset;
    index_a = 8'(average) + (8'(alpha_div2) <<< 1);
    index_b = 8'(average) + (8'(beta_div2) <<< 1);
    index_a_out = clip_index(index_a);
    alpha = alpha_of(index_a_out);
    beta = beta_of(clip_index(index_b));
  end

endmodule
