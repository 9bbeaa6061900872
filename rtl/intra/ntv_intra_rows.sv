// Intra 16x16 and chroma row prediction
module ntv_intra_rows
  import ntv_intra_pkg::*;
(
    input logic clk,
    input logic setup,
    input logic [1:0] luma_mode,
    input logic [1:0] chroma_mode,
    input logic [1:0] left_valid,
    input logic top_valid,
    input logic [15:0][7:0] top_luma,
    input logic [15:0][7:0] left_luma,
    input pixel_t corner_luma,
    input logic [1:0][7:0][7:0] top_chroma,
    input logic [1:0][7:0][7:0] left_chroma,
    input logic [1:0][7:0] corner_chroma,
    input logic [4:0] row,
    output logic [15:0][7:0] pred_row
);

  localparam int unsigned PLANE_W = 20;

  typedef logic signed [PLANE_W-1:0] plane_t;

  pixel_t luma_dc;
  plane_t luma_a;
  plane_t luma_b;
  plane_t luma_c;
  logic [1:0][3:0][7:0] chroma_dc;
  plane_t [1:0] chroma_a;
  plane_t [1:0] chroma_b;
  plane_t [1:0] chroma_c;
  logic left_whole;

  // Intra 16x16 needs every left sample, chroma DC only those of its block row
  assign left_whole = &left_valid;

  // Luma DC and plane parameters
  always_ff @(posedge clk) begin
    if (setup) begin
      logic [12:0] top_sum;
      logic [12:0] left_sum;
      plane_t h;
      plane_t v;
      top_sum  = '0;
      left_sum = '0;
      for (int k = 0; k < 16; k++) begin
        top_sum  = top_sum + 13'(top_luma[k]);
        left_sum = left_sum + 13'(left_luma[k]);
      end
      if (left_whole && top_valid) begin
        luma_dc <= pixel_t'((top_sum + left_sum + 13'd16) >> 5);
      end else if (left_whole) begin
        luma_dc <= pixel_t'((left_sum + 13'd8) >> 4);
      end else if (top_valid) begin
        luma_dc <= pixel_t'((top_sum + 13'd8) >> 4);
      end else begin
        luma_dc <= 8'd128;
      end
      h = '0;
      v = '0;
      for (int k = 0; k < 8; k++) begin
        plane_t far_top;
        plane_t near_top;
        plane_t far_left;
        plane_t near_left;
        far_top = plane_t'(top_luma[8+k]);
        far_left = plane_t'(left_luma[8+k]);
        near_top = (k == 7) ? plane_t'(corner_luma) : plane_t'(top_luma[6-k]);
        near_left = (k == 7) ? plane_t'(corner_luma) : plane_t'(left_luma[6-k]);
        h = h + plane_t'(k + 1) * (far_top - near_top);
        v = v + plane_t'(k + 1) * (far_left - near_left);
      end
      luma_a <= plane_t'(16) * (plane_t'(left_luma[15]) + plane_t'(top_luma[15]));
      luma_b <= (plane_t'(5) * h + plane_t'(32)) >>> 6;
      luma_c <= (plane_t'(5) * v + plane_t'(32)) >>> 6;
    end
  end

  // Chroma DC per 4x4 block and plane parameters
  always_ff @(posedge clk) begin
    if (setup) begin
      for (int c = 0; c < 2; c++) begin
        logic [10:0] top0;
        logic [10:0] top1;
        logic [10:0] left0;
        logic [10:0] left1;
        plane_t h;
        plane_t v;
        top0 = 11'(top_chroma[c][0]) + 11'(top_chroma[c][1]) + 11'(top_chroma[c][2]) + 11'(top_chroma[c][3]);
        top1 = 11'(top_chroma[c][4]) + 11'(top_chroma[c][5]) + 11'(top_chroma[c][6]) + 11'(top_chroma[c][7]);
        left0 = 11'(left_chroma[c][0]) + 11'(left_chroma[c][1]) + 11'(left_chroma[c][2]) + 11'(left_chroma[c][3]);
        left1 = 11'(left_chroma[c][4]) + 11'(left_chroma[c][5]) + 11'(left_chroma[c][6]) + 11'(left_chroma[c][7]);

        // Blocks on the diagonal use both edges
        if (left_valid[0] && top_valid) begin
          chroma_dc[c][0] <= pixel_t'((top0 + left0 + 11'd4) >> 3);
        end else if (top_valid) begin
          chroma_dc[c][0] <= pixel_t'((top0 + 11'd2) >> 2);
        end else if (left_valid[0]) begin
          chroma_dc[c][0] <= pixel_t'((left0 + 11'd2) >> 2);
        end else begin
          chroma_dc[c][0] <= 8'd128;
        end
        if (left_valid[1] && top_valid) begin
          chroma_dc[c][3] <= pixel_t'((top1 + left1 + 11'd4) >> 3);
        end else if (top_valid) begin
          chroma_dc[c][3] <= pixel_t'((top1 + 11'd2) >> 2);
        end else if (left_valid[1]) begin
          chroma_dc[c][3] <= pixel_t'((left1 + 11'd2) >> 2);
        end else begin
          chroma_dc[c][3] <= 8'd128;
        end

        // Top right block prefers the top edge, bottom left the left edge
        if (top_valid) begin
          chroma_dc[c][1] <= pixel_t'((top1 + 11'd2) >> 2);
        end else if (left_valid[0]) begin
          chroma_dc[c][1] <= pixel_t'((left0 + 11'd2) >> 2);
        end else begin
          chroma_dc[c][1] <= 8'd128;
        end
        if (left_valid[1]) begin
          chroma_dc[c][2] <= pixel_t'((left1 + 11'd2) >> 2);
        end else if (top_valid) begin
          chroma_dc[c][2] <= pixel_t'((top0 + 11'd2) >> 2);
        end else begin
          chroma_dc[c][2] <= 8'd128;
        end

        h = '0;
        v = '0;
        for (int k = 0; k < 4; k++) begin
          plane_t near_top;
          plane_t near_left;
          near_top = (k == 3) ? plane_t'(corner_chroma[c]) : plane_t'(top_chroma[c][2-k]);
          near_left = (k == 3) ? plane_t'(corner_chroma[c]) : plane_t'(left_chroma[c][2-k]);
          h = h + plane_t'(k + 1) * (plane_t'(top_chroma[c][4+k]) - near_top);
          v = v + plane_t'(k + 1) * (plane_t'(left_chroma[c][4+k]) - near_left);
        end
        chroma_a[c] <= plane_t'(16) * (plane_t'(left_chroma[c][7]) + plane_t'(top_chroma[c][7]));
        chroma_b[c] <= (plane_t'(34) * h + plane_t'(32)) >>> 6;
        chroma_c[c] <= (plane_t'(34) * v + plane_t'(32)) >>> 6;
      end
    end
  end

  // Predict one row: 0 to 15 luma, 16 to 23 chroma with Cb in lanes 0 to 7
  always_comb begin
    plane_t luma_base;
    plane_t [1:0] chroma_base;
    logic [2:0] chroma_row;
    int c;
    int cx;
    pred_row   = '0;
    chroma_row = row[2:0];
    luma_base  = luma_a + luma_c * (plane_t'(row[3:0]) - plane_t'(7)) + plane_t'(16);
    for (int k = 0; k < 2; k++) begin
      chroma_base[k] = chroma_a[k] + chroma_c[k] * (plane_t'(chroma_row) - plane_t'(3)) +
          plane_t'(16);
    end
    for (int x = 0; x < 16; x++) begin
      c  = x / 8;
      cx = x % 8;
      if (!row[4]) begin
        case (luma_mode)
          2'd0: pred_row[x] = top_luma[x];
          2'd1: pred_row[x] = left_luma[row[3:0]];
          2'd2: pred_row[x] = luma_dc;
          default: pred_row[x] = clip_pixel(18'((luma_base + luma_b * plane_t'(x - 7)) >>> 5));
        endcase
      end else begin
        case (chroma_mode)
          2'd0: pred_row[x] = chroma_dc[c][{chroma_row[2], 1'(cx/4)}];
          2'd1: pred_row[x] = left_chroma[c][chroma_row];
          2'd2: pred_row[x] = top_chroma[c][cx];
          default: begin
            pred_row[x] = clip_pixel(18'((chroma_base[c] + chroma_b[c] * plane_t'(cx - 3)) >>> 5));
          end
        endcase
      end
    end
  end

endmodule
