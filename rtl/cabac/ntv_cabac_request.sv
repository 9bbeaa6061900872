// CABAC request fields and cache rows
module ntv_cabac_request
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned LINES = 16,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
    input logic clk,

    // Request port fields
    input cabac_op_e req_op,
    input cabac_ctx_t req_ctx0,
    input cabac_ctx_t req_ctx1_if0,
    input cabac_ctx_t req_ctx1_if1,
    input logic req_two_if0,
    input logic req_two_if1,
    input logic [3:0] req_block_cat,
    input logic [6:0] req_max_coef,
    input logic req_field,
    input logic req_accept,
    input logic idle,

    // Offered and accepted request
    output req_t req_in,
    output req_t req_q,

    // Flop cache tags and the rows the request needs
    input logic [LINES-1:0] line_valid,
    input logic [LINES-1:0][ROW_ADDR_W-1:0] line_tag,
    output logic all_hit,
    output logic [ROW_ADDR_W-1:0] fill_row,
    output logic [LINES-1:0] fill_keep
);

  localparam int unsigned NEED_ROWS = 10;

  // Decode the offered request with its residual context bases
  always_comb begin
    req_in.op = req_op;
    req_in.ctx0 = req_ctx0;
    req_in.ctx1_if0 = req_ctx1_if0;
    req_in.ctx1_if1 = req_ctx1_if1;
    req_in.two_if0 = req_two_if0;
    req_in.two_if1 = req_two_if1;
    req_in.cbf = (req_op == CABAC_RESIDUAL) && req_two_if1;
    req_in.cat3 = (req_block_cat == 4'd3);
    req_in.cat5 = (req_block_cat == 4'd5);
    req_in.field = req_field;
    req_in.last_pos = POS_W'(req_max_coef - 7'd1);
    req_in.single = (req_max_coef == 7'd1);
    req_in.map_two = (req_max_coef > 7'd2);
    if (req_block_cat == 4'd5) begin
      req_in.sig_base  = req_field ? SIG8X8_FIELD_BASE : SIG8X8_FRAME_BASE;
      req_in.last_base = req_field ? LAST8X8_FIELD_BASE : LAST8X8_FRAME_BASE;
      req_in.abs_base  = ABS8X8_BASE;
    end else begin
      req_in.sig_base = (req_field ? SIG_FIELD_BASE : SIG_FRAME_BASE) + cat_offset(req_block_cat);
      req_in.last_base = (req_field ? LAST_FIELD_BASE : LAST_FRAME_BASE) +
          cat_offset(req_block_cat);
      req_in.abs_base = ABS_BASE + abs_cat_offset(req_block_cat);
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_q <= req_in;
    end
  end

  // An idle engine checks the rows of the request it is offered. The rows need only the
  // contexts and bases, not the flags.
  /* verilator lint_off UNUSEDSIGNAL */
  req_t req_now;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_now = idle ? req_in : req_q;

  // Cache row lookup
  function automatic logic cache_hit(logic [ROW_ADDR_W-1:0] row);
    logic hit;
    hit = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      hit = hit | (line_valid[line] && (line_tag[line] == row));
    end
    return hit;
  endfunction

  // Offsets that reach every row of the map contexts; chroma DC uses three
  function automatic cabac_ctx_t map_span(int part);
    if (req_now.cat3) return (part == 0) ? 10'd0 : 10'd2;
    return 10'(7 * part);
  endfunction

  // Rows the request needs in the cache
  logic [NEED_ROWS-1:0][ROW_ADDR_W-1:0] need_row;
  logic [NEED_ROWS-1:0] need_en;
  logic [NEED_ROWS-1:0] need_miss;

  always_comb begin
    need_row = '0;
    need_en  = '0;
    if (req_now.op == CABAC_RESIDUAL) begin
      // Fifteen map contexts span at most three rows, ten level contexts likewise
      for (int part = 0; part < 3; part++) begin
        need_row[part]   = ROW_ADDR_W'((req_now.sig_base + map_span(part)) >> 3);
        need_row[3+part] = ROW_ADDR_W'((req_now.last_base + map_span(part)) >> 3);
      end
      need_row[6] = ROW_ADDR_W'(req_now.abs_base >> 3);
      need_row[7] = ROW_ADDR_W'((req_now.abs_base + 10'd4) >> 3);
      need_row[8] = ROW_ADDR_W'((req_now.abs_base + 10'd9) >> 3);
      need_row[9] = req_now.ctx0[CABAC_CTX_W-1:3];
      need_en = {req_now.cbf, 9'h1ff};
    end else begin
      need_row[0] = req_now.ctx0[CABAC_CTX_W-1:3];
      need_row[1] = req_now.ctx1_if0[CABAC_CTX_W-1:3];
      need_row[2] = req_now.ctx1_if1[CABAC_CTX_W-1:3];
      need_en[0]  = 1'b1;
      need_en[1]  = req_now.two_if0;
      need_en[2]  = req_now.two_if1;
    end
    for (int need = 0; need < NEED_ROWS; need++) begin
      need_miss[need] = need_en[need] && !cache_hit(need_row[need]);
    end
    fill_keep = '0;
    for (int line = 0; line < LINES; line++) begin
      for (int need = 0; need < NEED_ROWS; need++) begin
        if (need_en[need] && line_valid[line] && (line_tag[line] == need_row[need])) begin
          fill_keep[line] = 1'b1;
        end
      end
    end
    fill_row = need_row[0];
    for (int need = NEED_ROWS - 1; need >= 0; need--) begin
      if (need_miss[need]) fill_row = need_row[need];
    end
  end

  assign all_hit = (need_miss == '0);

  // ctxBlockCatOffset, H.264 Table 9-40
  function automatic cabac_ctx_t cat_offset(logic [3:0] cat);
    case (cat)
      4'd1: return 10'd15;
      4'd2: return 10'd29;
      4'd3: return 10'd44;
      4'd4: return 10'd47;
      default: return 10'd0;
    endcase
  endfunction

  function automatic cabac_ctx_t abs_cat_offset(logic [3:0] cat);
    case (cat)
      4'd1: return 10'd10;
      4'd2: return 10'd20;
      4'd3: return 10'd30;
      4'd4: return 10'd39;
      default: return 10'd0;
    endcase
  endfunction

endmodule
