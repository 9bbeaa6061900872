// CABAC engine assertions
module ntv_cabac_check
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned LINES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cancel,
    input logic live_q,
    input range_t range_q,
    input range_t offset_q,
    input logic init_valid,
    input logic init_ready,
    input logic req_valid,
    input logic req_ready,
    input cabac_op_e req_op,
    input cabac_ctx_t req_ctx0,
    input logic [6:0] req_max_coef,
    input logic rsp_valid,
    input logic init_accept,
    input logic req_accept,
    input logic bits_valid,
    input logic bits_ready,
    input logic [31:0] bits_data,
    input logic [5:0] bits_count,
    input logic bits_end,
    input logic [4:0] bits_used,
    input logic bits_release,
    input logic take,
    input logic lent_q,
    input logic [63:0] buffer_q,
    input logic [6:0] buffer_count_q,
    input logic buffer_end_q,
    input logic stop_taken_q,
    input logic coef_push,
    input logic coef_push_ready,
    input logic [2:0] coef_fill,
    input logic [6:0] stack_count_q,
    input logic [1:0] update_en,
    input logic fill_req,
    input logic armed_q,
    input logic all_hit,
    input logic residual_phase,
    input logic [LINES-1:0] line_valid,
    input logic [LINES-1:0][6:0] line_tag,
    input logic [6:0] step_row0,
    input logic [6:0] step_row1_if0,
    input logic [6:0] step_row1_if1,
    input logic step_two_if0,
    input logic step_two_if1
);

  function automatic logic cached(logic [6:0] row);
    logic hit;
    hit = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      hit = hit | (line_valid[line] && (line_tag[line] == row));
    end
    return hit;
  endfunction

  // Every context an armed step decodes is cached, so its update lands
  logic hit0;
  logic hit1_if0;
  logic hit1_if1;

  assign hit0 = cached(step_row0);
  assign hit1_if0 = cached(step_row1_if0);
  assign hit1_if1 = cached(step_row1_if1);

  a_step_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed_q |-> hit0 && (!step_two_if0 || hit1_if0) && (!step_two_if1 || hit1_if1));

  // Range and offset after every renormalization
  a_range_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    live_q |-> (range_q >= 9'd256) && (offset_q < range_q));

  // Nothing is accepted in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !init_ready && !req_ready && !bits_ready);

  // A request waits unchanged until it is taken
  logic [19:0] req_fields;

  assign req_fields = {req_op, req_ctx0, req_max_coef};

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || cancel)
    req_valid && !req_ready && !init_valid |=> req_valid && $stable(
      req_fields
  ));

  // Responses are single-cycle pulses
  a_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |=> !rsp_valid);

  // Offered words are zero past their count, and only the last word is short
  a_bits_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    bits_valid |-> (bits_count <= 6'd32) && ((bits_data << bits_count) == '0) &&
        (bits_end || (bits_count == 6'd32)));

  // A taken word and its stop bit always fit, and nothing follows the last word
  a_bits_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (7'(buffer_count_q) + 7'(bits_count) <= 7'd63) && !buffer_end_q);

  // The ready is given only while bits are lent, never with the release
  a_bits_ready_lent :
  assert property (@(posedge clk) disable iff (!rst_n) bits_ready |-> lent_q && !bits_release);

  a_bits_release_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bits_release |=> !bits_release);

  // One step reports at most 16 bits, and never bits it does not hold
  a_bits_used :
  assert property (@(posedge clk) disable iff (!rst_n) bits_used <= 5'd16);

  // Buffered bits past the count are zero, apart from the stop bit
  a_buffer_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_count_q <= 7'd63) &&
        ((buffer_q << buffer_count_q) == ((buffer_end_q && !stop_taken_q) ? {1'b1, 63'd0} : '0)));

  // An empty engine that no longer lends holds nothing
  a_buffer_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lent_q |-> (buffer_count_q == '0) && !buffer_end_q);

  // Coefficients go only into free queue space
  a_coef_space :
  assert property (@(posedge clk) disable iff (!rst_n || cancel) coef_push |-> coef_push_ready);

  // A cancel leaves nothing behind: no response, no coefficient and no live engine
  a_cancel_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel |=> !live_q && !rsp_valid && (coef_fill == '0) && !req_ready);

  a_cancel_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> !init_accept && !req_accept && !take);

  a_cancel_release :
  assert property (@(posedge clk) disable iff (!rst_n) cancel && lent_q |=> bits_release && !bits_ready);

  a_coef_fill :
  assert property (@(posedge clk) disable iff (!rst_n) coef_fill <= 3'd4);

  // The position stack holds at most one block
  a_stack :
  assert property (@(posedge clk) disable iff (!rst_n) stack_count_q <= 7'd64);

  // Fills and context updates never meet
  a_fill_update :
  assert property (@(posedge clk) disable iff (!rst_n) fill_req |-> update_en == '0);

  // Residual steps find every row cached
  a_residual_hit :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && residual_phase |-> all_hit);

endmodule

bind ntv_cabac_core ntv_cabac_check #(
    .LINES(LINES)
) u_check (
    .clk(clk),
    .rst_n(rst_n),
    .cancel(cabac.cancel),
    .live_q(live_q),
    .range_q(range_q),
    .offset_q(offset_q),
    .init_valid(cabac.init_valid),
    .init_ready(cabac.init_ready),
    .req_valid(cabac.req_valid),
    .req_ready(cabac.req_ready),
    .req_op(cabac.req_op),
    .req_ctx0(cabac.req_ctx0),
    .req_max_coef(cabac.req_max_coef),
    .rsp_valid(cabac.rsp_valid),
    .init_accept(init_accept),
    .req_accept(req_accept),
    .bits_valid(cabac.bits_valid),
    .bits_ready(cabac.bits_ready),
    .bits_data(cabac.bits_data),
    .bits_count(cabac.bits_count),
    .bits_end(cabac.bits_end),
    .bits_used(cabac.bits_used),
    .bits_release(cabac.bits_release),
    .take(take),
    .lent_q(lent_q),
    .buffer_q(buffer_q),
    .buffer_count_q(buffer_count_q),
    .buffer_end_q(buffer_end_q),
    .stop_taken_q(stop_taken_q),
    .coef_push(coef_push),
    .coef_push_ready(coef_push_ready),
    .coef_fill(coef_fill),
    .stack_count_q(stack_count_q),
    .update_en(update_en),
    .fill_req(fill_req),
    .armed_q(armed_q),
    .all_hit(all_hit),
    .residual_phase((ctrl_q.phase == PH_CBF) || (ctrl_q.phase == PH_SIG) ||
                    (ctrl_q.phase == PH_LAST) || (ctrl_q.phase == PH_LVL)),
    .line_valid(line_valid),
    .line_tag(line_tag),
    .step_row0(step_q.desc.ctx0[ntv_pkg::CABAC_CTX_W-1:3]),
    .step_row1_if0(step_q.desc.ctx1_if0[ntv_pkg::CABAC_CTX_W-1:3]),
    .step_row1_if1(step_q.desc.ctx1_if1[ntv_pkg::CABAC_CTX_W-1:3]),
    .step_two_if0(step_q.desc.two_if0),
    .step_two_if1(step_q.desc.two_if1)
);
