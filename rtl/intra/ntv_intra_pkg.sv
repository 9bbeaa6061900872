// Intra prediction functions
package ntv_intra_pkg;

  typedef logic [7:0] pixel_t;

  // Clip a signed sum to a sample
  function automatic pixel_t clip_pixel(input logic signed [17:0] value);
    if (value < 0) begin
      return 8'd0;
    end else if (value > 255) begin
      return 8'd255;
    end
    return pixel_t'(value);
  endfunction

  // Saturate a residual to nine bits; the clipped sum with any sample is unchanged
  function automatic logic signed [8:0] saturate_residual(input logic signed [15:0] value);
    if (value < -256) begin
      return -9'sd256;
    end else if (value > 255) begin
      return 9'sd255;
    end
    return 9'(value);
  endfunction

  // Reconstruct one sample
  function automatic pixel_t add_residual(input pixel_t prediction,
                                          input logic signed [8:0] residual);
    return clip_pixel(18'($signed({1'b0, prediction})) + 18'(residual));
  endfunction

  // Three-tap and two-tap filters
  function automatic pixel_t tap3(input pixel_t a, input pixel_t b, input pixel_t c);
    logic [9:0] sum;
    sum = 10'(a) + 10'(b) + 10'(b) + 10'(c) + 10'd2;
    return pixel_t'(sum >> 2);
  endfunction

  function automatic pixel_t tap2(input pixel_t a, input pixel_t b);
    logic [8:0] sum;
    sum = 9'(a) + 9'(b) + 9'd1;
    return pixel_t'(sum >> 1);
  endfunction

  // Keep an edge index in range for the branches a position never takes
  function automatic int ix(input int index);
    if (index < 0) begin
      return 0;
    end else if (index > 12) begin
      return 12;
    end
    return index;
  endfunction

  // Intra 4x4 prediction. edge[0..3] is P[-1,3] down to P[-1,0], edge[4] is
  // P[-1,-1] and edge[5..12] is P[0..7,-1] with the top right already substituted.
  function automatic logic [15:0][7:0] predict_4x4(input logic [3:0] mode,
                                                   input logic [12:0][7:0] edge_pixels,
                                                   input logic left_valid, input logic top_valid);
    logic [15:0][7:0] pred;
    logic [10:0] top_sum;
    logic [10:0] left_sum;
    pixel_t dc;
    top_sum = 11'(edge_pixels[5]) + 11'(edge_pixels[6]) + 11'(edge_pixels[7]) + 11'(edge_pixels[8]);
    left_sum = 11'(edge_pixels[0]) + 11'(edge_pixels[1]) + 11'(edge_pixels[2]) + 11'(edge_pixels[3]);
    if (left_valid && top_valid) begin
      dc = pixel_t'((top_sum + left_sum + 11'd4) >> 3);
    end else if (left_valid) begin
      dc = pixel_t'((left_sum + 11'd2) >> 2);
    end else if (top_valid) begin
      dc = pixel_t'((top_sum + 11'd2) >> 2);
    end else begin
      dc = 8'd128;
    end
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        int z;
        int i;
        pixel_t value;
        case (mode)
          // Vertical
          4'd0: value = edge_pixels[ix(5+x)];
          // Horizontal
          4'd1: value = edge_pixels[ix(3-y)];
          // DC
          4'd2: value = dc;
          // Diagonal down left
          4'd3: begin
            if (x == 3 && y == 3) begin
              value = tap3(edge_pixels[11], edge_pixels[12], edge_pixels[12]);
            end else begin
              value = tap3(edge_pixels[ix(5+x+y)], edge_pixels[ix(6+x+y)], edge_pixels[ix(7+x+y)]);
            end
          end
          // Diagonal down right
          4'd4: begin
            i = 4 + x - y;
            value = tap3(edge_pixels[ix(i-1)], edge_pixels[ix(i)], edge_pixels[ix(i+1)]);
          end
          // Vertical right
          4'd5: begin
            z = 2 * x - y;
            i = 5 + x - (y >> 1);
            if (z >= 0 && z % 2 == 0) begin
              value = tap2(edge_pixels[ix(i-1)], edge_pixels[ix(i)]);
            end else if (z >= 0) begin
              value = tap3(edge_pixels[ix(i-2)], edge_pixels[ix(i-1)], edge_pixels[ix(i)]);
            end else if (z == -1) begin
              value = tap3(edge_pixels[3], edge_pixels[4], edge_pixels[5]);
            end else begin
              value = tap3(edge_pixels[ix(4-y)], edge_pixels[ix(5-y)], edge_pixels[ix(6-y)]);
            end
          end
          // Horizontal down
          4'd6: begin
            z = 2 * y - x;
            i = 3 - (y - (x >> 1));
            if (z >= 0 && z % 2 == 0) begin
              value = tap2(edge_pixels[ix(i+1)], edge_pixels[ix(i)]);
            end else if (z >= 0) begin
              value = tap3(edge_pixels[ix(i+2)], edge_pixels[ix(i+1)], edge_pixels[ix(i)]);
            end else if (z == -1) begin
              value = tap3(edge_pixels[3], edge_pixels[4], edge_pixels[5]);
            end else begin
              value = tap3(edge_pixels[ix(4+x)], edge_pixels[ix(3+x)], edge_pixels[ix(2+x)]);
            end
          end
          // Vertical left
          4'd7: begin
            i = 5 + x + (y >> 1);
            if (y % 2 == 0) begin
              value = tap2(edge_pixels[ix(i)], edge_pixels[ix(i+1)]);
            end else begin
              value = tap3(edge_pixels[ix(i)], edge_pixels[ix(i+1)], edge_pixels[ix(i+2)]);
            end
          end
          // Horizontal up
          4'd8: begin
            z = x + 2 * y;
            i = 3 - (y + (x >> 1));
            if (z > 5) begin
              value = edge_pixels[0];
            end else if (z == 5) begin
              value = tap3(edge_pixels[1], edge_pixels[0], edge_pixels[0]);
            end else if (z % 2 == 0) begin
              value = tap2(edge_pixels[ix(i)], edge_pixels[ix(i-1)]);
            end else begin
              value = tap3(edge_pixels[ix(i)], edge_pixels[ix(i-1)], edge_pixels[ix(i-2)]);
            end
          end
          default: value = dc;
        endcase
        pred[y*4+x] = value;
      end
    end
    return pred;
  endfunction

  // Keep an 8x8 edge index in range for the branches a position never takes
  function automatic int ix8(input int index);
    if (index < 0) begin
      return 0;
    end else if (index > 24) begin
      return 24;
    end
    return index;
  endfunction

  // Reference sample filtering for Intra 8x8. raw[0..7] is P[-1,7] down to
  // P[-1,0], raw[8] is P[-1,-1] and raw[9..24] is P[0..15,-1] with the top
  // right already substituted.
  function automatic logic [24:0][7:0] filter_8x8(input logic [24:0][7:0] raw,
                                                  input logic left_valid, input logic top_valid,
                                                  input logic corner_valid);
    logic [24:0][7:0] out;
    out = raw;
    if (top_valid) begin
      out[9] = corner_valid ? tap3(raw[8], raw[9], raw[10]) : tap3(raw[9], raw[9], raw[10]);
      for (int x = 1; x < 15; x++) begin
        out[9+x] = tap3(raw[8+x], raw[9+x], raw[10+x]);
      end
      out[24] = tap3(raw[23], raw[24], raw[24]);
    end
    if (corner_valid) begin
      if (top_valid && left_valid) begin
        out[8] = tap3(raw[9], raw[8], raw[7]);
      end else if (top_valid) begin
        out[8] = tap3(raw[8], raw[8], raw[9]);
      end else if (left_valid) begin
        out[8] = tap3(raw[8], raw[8], raw[7]);
      end
    end
    if (left_valid) begin
      out[7] = corner_valid ? tap3(raw[8], raw[7], raw[6]) : tap3(raw[7], raw[7], raw[6]);
      for (int y = 1; y < 7; y++) begin
        out[7-y] = tap3(raw[8-y], raw[7-y], raw[6-y]);
      end
      out[0] = tap3(raw[1], raw[0], raw[0]);
    end
    return out;
  endfunction

  // Intra 8x8 prediction from the filtered edge, same layout as filter_8x8
  function automatic logic [63:0][7:0] predict_8x8(input logic [3:0] mode,
                                                   input logic [24:0][7:0] e,
                                                   input logic left_valid, input logic top_valid);
    logic [63:0][7:0] pred;
    logic [11:0] top_sum;
    logic [11:0] left_sum;
    pixel_t dc;
    top_sum  = '0;
    left_sum = '0;
    for (int k = 0; k < 8; k++) begin
      top_sum  = top_sum + 12'(e[9+k]);
      left_sum = left_sum + 12'(e[7-k]);
    end
    if (left_valid && top_valid) begin
      dc = pixel_t'((top_sum + left_sum + 12'd8) >> 4);
    end else if (left_valid) begin
      dc = pixel_t'((left_sum + 12'd4) >> 3);
    end else if (top_valid) begin
      dc = pixel_t'((top_sum + 12'd4) >> 3);
    end else begin
      dc = 8'd128;
    end
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        int z;
        int i;
        pixel_t value;
        case (mode)
          // Vertical
          4'd0: value = e[ix8(9+x)];
          // Horizontal
          4'd1: value = e[ix8(7-y)];
          // DC
          4'd2: value = dc;
          // Diagonal down left
          4'd3: begin
            if (x == 7 && y == 7) begin
              value = tap3(e[23], e[24], e[24]);
            end else begin
              value = tap3(e[ix8(9+x+y)], e[ix8(10+x+y)], e[ix8(11+x+y)]);
            end
          end
          // Diagonal down right
          4'd4: begin
            i = 8 + x - y;
            value = tap3(e[ix8(i-1)], e[ix8(i)], e[ix8(i+1)]);
          end
          // Vertical right
          4'd5: begin
            z = 2 * x - y;
            i = 9 + x - (y >> 1);
            if (z >= 0 && z % 2 == 0) begin
              value = tap2(e[ix8(i-1)], e[ix8(i)]);
            end else if (z >= 0) begin
              value = tap3(e[ix8(i-2)], e[ix8(i-1)], e[ix8(i)]);
            end else if (z == -1) begin
              value = tap3(e[7], e[8], e[9]);
            end else begin
              i = 7 - (y - 2 * x - 1);
              value = tap3(e[ix8(i)], e[ix8(i+1)], e[ix8(i+2)]);
            end
          end
          // Horizontal down
          4'd6: begin
            z = 2 * y - x;
            i = 7 - (y - (x >> 1));
            if (z >= 0 && z % 2 == 0) begin
              value = tap2(e[ix8(i+1)], e[ix8(i)]);
            end else if (z >= 0) begin
              value = tap3(e[ix8(i+2)], e[ix8(i+1)], e[ix8(i)]);
            end else if (z == -1) begin
              value = tap3(e[7], e[8], e[9]);
            end else begin
              i = 9 + (x - 2 * y - 1);
              value = tap3(e[ix8(i)], e[ix8(i-1)], e[ix8(i-2)]);
            end
          end
          // Vertical left
          4'd7: begin
            i = 9 + x + (y >> 1);
            if (y % 2 == 0) begin
              value = tap2(e[ix8(i)], e[ix8(i+1)]);
            end else begin
              value = tap3(e[ix8(i)], e[ix8(i+1)], e[ix8(i+2)]);
            end
          end
          // Horizontal up
          4'd8: begin
            z = x + 2 * y;
            i = 7 - (y + (x >> 1));
            if (z > 13) begin
              value = e[0];
            end else if (z == 13) begin
              value = tap3(e[1], e[0], e[0]);
            end else if (z % 2 == 0) begin
              value = tap2(e[ix8(i)], e[ix8(i-1)]);
            end else begin
              value = tap3(e[ix8(i)], e[ix8(i-1)], e[ix8(i-2)]);
            end
          end
          default: value = dc;
        endcase
        pred[y*8+x] = value;
      end
    end
    return pred;
  endfunction

endpackage
