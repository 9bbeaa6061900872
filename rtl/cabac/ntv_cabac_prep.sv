// CABAC step preparation
module ntv_cabac_prep
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned LINES = 16,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
    // Current step and controller state
    input ctrl_t ctrl,
    input step_t step,
    input ctrl_t resume_ctrl,

    // Request of the current step, and the request offered to an idle engine
    input req_t req,
    input req_t start_req,
    input logic [POS_W-1:0] stack_top,
    input logic stack_empty,

    // Flop cache
    input logic [LINES-1:0] line_valid,
    input logic [LINES-1:0][ROW_ADDR_W-1:0] line_tag,
    input ctx_row_t [LINES-1:0] line_data,

    // Prepared moves and steps
    output move_t [3:0] moves,
    output step_t [3:0] next_steps,
    output fwd_t [3:0] fwds,
    output step_t start_step,
    output step_t resume_step,
    output move_t suffix_move
);

  fwd_t no_fwd;

  assign no_fwd = '0;

  // Context lookup in the flop cache
  function automatic ctx_state_t cache_read(cabac_ctx_t ctx);
    ctx_state_t value;
    value = '0;
    for (int line = 0; line < LINES; line++) begin
      if (line_valid[line] && (line_tag[line] == ctx[CABAC_CTX_W-1:3])) begin
        value = value | line_data[line][ctx[2:0]];
      end
    end
    return value;
  endfunction

  // Each context function reads only a few request fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Context increments of the significance map
  function automatic cabac_ctx_t sig_ctx(req_t r, logic [POS_W:0] index);
    logic [POS_W-1:0] pos;
    logic [3:0] inc8x8;
    pos = (index > 7'd63) ? 6'd63 : index[POS_W-1:0];
    inc8x8 = r.field ? SIG8X8_FIELD[pos] : SIG8X8_FRAME[pos];
    if (r.cat5) return r.sig_base + 10'(inc8x8);
    if (r.cat3) return r.sig_base + ((pos > 6'd2) ? 10'd2 : 10'(pos));
    return r.sig_base + 10'(pos);
  endfunction

  function automatic cabac_ctx_t last_ctx(req_t r, logic [POS_W:0] index);
    logic [POS_W-1:0] pos;
    pos = (index > 7'd63) ? 6'd63 : index[POS_W-1:0];
    if (r.cat5) return r.last_base + 10'(LAST8X8[pos]);
    if (r.cat3) return r.last_base + ((pos > 6'd2) ? 10'd2 : 10'(pos));
    return r.last_base + 10'(pos);
  endfunction

  // Level prefix contexts
  function automatic cabac_ctx_t level_first_ctx(req_t r, logic [2:0] eq1, logic [2:0] gt1);
    if (gt1 != '0) return r.abs_base;
    return r.abs_base + ((eq1 >= 3'd3) ? 10'd4 : 10'(eq1) + 10'd1);
  endfunction

  function automatic cabac_ctx_t level_rest_ctx(req_t r, logic [2:0] gt1);
    logic [2:0] limit;
    limit = r.cat3 ? 3'd3 : 3'd4;
    return r.abs_base + 10'd5 + 10'((gt1 > limit) ? limit : gt1);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Contexts and bin pattern of the step a controller state asks for
  function automatic desc_t describe(req_t r, ctrl_t target);
    desc_t desc;
    logic [POS_W:0] next_pos;
    next_pos = {1'b0, target.pos} + 7'd1;
    desc = '0;
    case (target.phase)
      PH_DEC: begin
        desc.ctx0 = r.ctx0;
        desc.ctx1_if0 = r.ctx1_if0;
        desc.ctx1_if1 = r.ctx1_if1;
        desc.two_if0 = r.two_if0;
        desc.two_if1 = r.two_if1;
      end
      // coded_block_flag, then significant_coeff_flag[0] after a 1
      PH_CBF: begin
        desc.ctx0 = r.ctx0;
        desc.ctx1_if0 = sig_ctx(r, '0);
        desc.ctx1_if1 = sig_ctx(r, '0);
        desc.two_if1 = (r.last_pos != '0);
      end
      PH_SIG: begin
        desc.ctx0 = sig_ctx(r, {1'b0, target.pos});
        desc.ctx1_if0 = sig_ctx(r, next_pos);
        desc.ctx1_if1 = last_ctx(r, {1'b0, target.pos});
        desc.two_if0 = (next_pos < {1'b0, r.last_pos});
        desc.two_if1 = 1'b1;
      end
      PH_LAST: begin
        desc.ctx0 = last_ctx(r, {1'b0, target.pos});
        desc.ctx1_if0 = sig_ctx(r, next_pos);
        desc.ctx1_if1 = desc.ctx0;
        desc.two_if0 = (next_pos < {1'b0, r.last_pos});
      end
      PH_LVL: begin
        desc.fuse = 1'b1;
        desc.two_if1 = (target.prefix < 4'(LEVEL_PREFIX_MAX - 1));
        if (target.prefix == '0) begin
          desc.ctx0 = level_first_ctx(r, target.eq1, target.gt1);
        end else begin
          desc.ctx0 = level_rest_ctx(r, target.gt1);
        end
        desc.ctx1_if0 = desc.ctx0;
        desc.ctx1_if1 = level_rest_ctx(r, target.gt1);
      end
      default: begin
      end
    endcase
    desc.same_if0 = (desc.ctx1_if0 == desc.ctx0);
    desc.same_if1 = (desc.ctx1_if1 == desc.ctx0);
    return desc;
  endfunction

  // Context value with this cycle's updates applied
  function automatic ctx_state_t lookup(cabac_ctx_t ctx, fwd_t fwd);
    if (fwd.en1 && (ctx == fwd.ctx1)) return fwd.value1;
    if (fwd.en0 && (ctx == fwd.ctx0)) return fwd.value0;
    return cache_read(ctx);
  endfunction

  // Options of a described step
  function automatic step_t prepare(desc_t desc, fwd_t fwd);
    step_t prepared;
    ctx_state_t value0;
    ctx_state_t value1_if0;
    ctx_state_t value1_if1;
    value0 = lookup(desc.ctx0, fwd);
    value1_if0 = desc.same_if0 ? ctx_update(value0, 1'b0) : lookup(desc.ctx1_if0, fwd);
    value1_if1 = desc.same_if1 ? ctx_update(value0, 1'b1) : lookup(desc.ctx1_if1, fwd);
    prepared.desc = desc;
    prepared.opt0 = make_opt(value0);
    prepared.opt1_if0 = make_opt(value1_if0);
    prepared.opt1_if1 = make_opt(value1_if1);
    return prepared;
  endfunction

  // Context updates of one outcome of the current step
  function automatic fwd_t outcome_updates(logic bin0, logic bin1);
    fwd_t fwd;
    ctx_state_t opt1;
    logic two;
    logic same;
    opt1 = bin0 ? {step.opt1_if1.state, step.opt1_if1.prob.mps} :
        {step.opt1_if0.state, step.opt1_if0.prob.mps};
    two = bin0 ? step.desc.two_if1 : step.desc.two_if0;
    same = bin0 ? step.desc.same_if1 : step.desc.same_if0;
    fwd.en0 = 1'b1;
    fwd.ctx0 = step.desc.ctx0;
    fwd.value0 = (two && same) ? ctx_update(opt1, bin1) :
        ctx_update({step.opt0.state, step.opt0.prob.mps}, bin0);
    fwd.en1 = two && !same;
    fwd.ctx1 = bin0 ? step.desc.ctx1_if1 : step.desc.ctx1_if0;
    fwd.value1 = ctx_update(opt1, bin1);
    return fwd;
  endfunction

  // Next coefficient of the level pass, or the end of the block
  function automatic move_t next_coef(move_t move, logic [2:0] eq1, logic [2:0] gt1);
    move_t result;
    result = move;
    result.ctrl.eq1 = eq1;
    result.ctrl.gt1 = gt1;
    result.ctrl.prefix = '0;
    if (stack_empty) begin
      result.ctrl.phase = PH_IDLE;
    end else begin
      result.pop = 1'b1;
      result.ctrl.pos = stack_top;
      result.ctrl.phase = PH_LVL;
    end
    return result;
  endfunction

  // Map position after a zero significance flag
  function automatic move_t map_advance(move_t move, logic [POS_W:0] index);
    move_t result;
    result = move;
    result.ctrl.prefix = '0;
    result.ctrl.eq1 = '0;
    result.ctrl.gt1 = '0;
    if (index >= {1'b0, req.last_pos}) begin
      result.ctrl.phase = PH_LVL;
      result.ctrl.pos   = req.last_pos;
    end else begin
      result.ctrl.phase = PH_SIG;
      result.ctrl.pos   = index[POS_W-1:0];
    end
    return result;
  endfunction

  // Controller move for one outcome of the current step
  function automatic move_t advance(logic bin0, logic bin1);
    move_t move;
    logic [POS_W:0] pos;
    logic two;
    logic [2:0] eq1_next;
    logic [2:0] gt1_next;
    logic [4:0] prefix_next;
    pos = {1'b0, ctrl.pos};
    two = bin0 ? step.desc.two_if1 : step.desc.two_if0;
    eq1_next = (ctrl.eq1 == 3'd7) ? ctrl.eq1 : ctrl.eq1 + 3'd1;
    gt1_next = (ctrl.gt1 == 3'd7) ? ctrl.gt1 : ctrl.gt1 + 3'd1;
    move = '0;
    move.ctrl = ctrl;
    case (ctrl.phase)
      PH_CBF: begin
        if (!bin0) begin
          move.ctrl.phase = PH_IDLE;
        end else if (!two) begin
          move.ctrl.phase = PH_LVL;
        end else if (!bin1) begin
          move = map_advance(move, 7'd1);
        end else begin
          move.ctrl.phase = PH_LAST;
        end
      end
      PH_SIG: begin
        if (!bin0) begin
          if (!two) begin
            move = map_advance(move, pos + 7'd1);
          end else if (!bin1) begin
            move = map_advance(move, pos + 7'd2);
          end else begin
            move.ctrl.phase = PH_LAST;
            move.ctrl.pos   = ctrl.pos + 1'b1;
          end
        end else if (!bin1) begin
          move.push = 1'b1;
          move.push_pos = ctrl.pos;
          move = map_advance(move, pos + 7'd1);
        end else begin
          move.ctrl.phase = PH_LVL;
          move.ctrl.prefix = '0;
          move.ctrl.eq1 = '0;
          move.ctrl.gt1 = '0;
        end
      end
      PH_LAST: begin
        if (bin0) begin
          move.ctrl.phase = PH_LVL;
          move.ctrl.prefix = '0;
          move.ctrl.eq1 = '0;
          move.ctrl.gt1 = '0;
        end else begin
          move.push = 1'b1;
          move.push_pos = ctrl.pos;
          if (!two) begin
            move = map_advance(move, pos + 7'd1);
          end else if (!bin1) begin
            move = map_advance(move, pos + 7'd2);
          end else begin
            move.ctrl.phase = PH_LAST;
            move.ctrl.pos   = ctrl.pos + 1'b1;
          end
        end
      end
      PH_LVL: begin
        prefix_next = {1'b0, ctrl.prefix} + 5'd1 + 5'(two);
        if (!bin0) begin
          move.emit = 1'b1;
          move.emit_abs = 16'(ctrl.prefix) + 16'd1;
        end else if (two && !bin1) begin
          move.emit = 1'b1;
          move.emit_abs = 16'(ctrl.prefix) + 16'd2;
        end else if (prefix_next >= 5'(LEVEL_PREFIX_MAX)) begin
          move.to_suffix  = 1'b1;
          move.ctrl.phase = PH_SUF;
        end else begin
          move.ctrl.prefix = prefix_next[3:0];
        end
        if (move.emit) begin
          if (move.emit_abs == 16'd1) begin
            move = next_coef(move, eq1_next, ctrl.gt1);
          end else begin
            move = next_coef(move, ctrl.eq1, gt1_next);
          end
        end
      end
      default: begin
        move.ctrl.phase = PH_IDLE;
      end
    endcase
    return move;
  endfunction

  // Four outcomes of the current step
  always_comb begin
    for (int outcome = 0; outcome < 4; outcome++) begin
      fwds[outcome] = outcome_updates(outcome[1], outcome[0]);
      moves[outcome] = advance(outcome[1], outcome[0]);
      next_steps[outcome] = prepare(describe(req, moves[outcome].ctrl), fwds[outcome]);
    end
  end

  // Take the bin pattern of a first step from the maxNumCoeff compares made at the port, which
  // keeps the last position subtraction off the path from the request input
  function automatic desc_t describe_start(req_t r);
    desc_t desc;
    ctrl_t target;
    target = start_ctrl(r);
    desc   = describe(r, target);
    if (target.phase == PH_SIG) desc.two_if0 = r.map_two;
    if (target.phase == PH_CBF) desc.two_if1 = !r.single;
    return desc;
  endfunction

  // First step of the offered request, and the step after a fill or a level suffix
  assign start_step  = prepare(describe_start(start_req), no_fwd);
  assign resume_step = prepare(describe(req, resume_ctrl), no_fwd);

  // Next coefficient after a level suffix
  always_comb begin
    move_t move;
    move = '0;
    move.ctrl = ctrl;
    suffix_move = next_coef(move, ctrl.eq1, (ctrl.gt1 == 3'd7) ? ctrl.gt1 : ctrl.gt1 + 3'd1);
  end

endmodule
