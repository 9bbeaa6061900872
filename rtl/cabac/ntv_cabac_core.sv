// CABAC request control and decision loop
module ntv_cabac_core
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned LINES = 16,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    ntv_cabac_if.engine cabac,

    // Context store
    output logic store_init_start,
    output logic [1:0] store_init_table,
    output qp_t store_init_qp,
    input logic store_init_busy,
    input logic [LINES-1:0] line_valid,
    input logic [LINES-1:0][ROW_ADDR_W-1:0] line_tag,
    input ctx_row_t [LINES-1:0] line_data,
    output logic [1:0] update_en,
    output cabac_ctx_t [1:0] update_ctx,
    output ctx_state_t [1:0] update_value,
    output logic fill_req,
    output logic [ROW_ADDR_W-1:0] fill_row,
    output logic [LINES-1:0] fill_keep,
    input logic fill_busy
);

  localparam int unsigned WINDOW_NEED = 16;
  localparam int unsigned BUF_BITS = 64;
  localparam int unsigned BUF_COUNT_W = 7;
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned USED_W = 5;
  localparam int unsigned COEF_W = POS_W + 16 + 1;
  localparam int unsigned COEF_DEPTH = 4;
  localparam int unsigned UEG_K_MAX = 15;
  localparam int unsigned BYPASS_MAX = 16;
  localparam int unsigned LEVEL_MAX = 32767;
  localparam int unsigned BIN_COUNT_W = 16;

  // Registers
  ctrl_t ctrl_q;
  step_t step_q;
  logic armed_q;
  logic live_q;
  logic err_q;
  logic stop_taken_q;
  range_t range_q;
  range_t offset_q;
  logic engine_only_q;
  logic [POS_W-1:0] stack_q[64];
  logic [POS_W:0] stack_count_q;
  logic [BIN_COUNT_W-1:0] coef_bins_q;
  logic [BIN_COUNT_W-1:0] other_bins_q;
  logic rsp_valid_q;
  logic [15:0] rsp_bins_q;
  logic [4:0] rsp_count_q;
  logic [15:0] rsp_value_q;

  logic req_accept;
  logic init_accept;

  // Bit buffer
  logic [BUF_BITS-1:0] buffer_q;
  logic [BUF_COUNT_W-1:0] buffer_count_q;
  logic buffer_end_q;
  logic lent_q;
  logic take;
  logic [WINDOW_NEED-1:0] bits;
  logic bits_ok;
  logic [31:0] fits_count;
  logic [31:0] fits_avail;
  logic stop_engine;
  logic [4:0] used;

  ntv_cabac_bitbuf #(
      .WINDOW_NEED(WINDOW_NEED),
      .BUF_BITS(BUF_BITS),
      .BUF_COUNT_W(BUF_COUNT_W),
      .WORD_BITS(WORD_BITS),
      .USED_W(USED_W)
  ) u_bitbuf (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cabac.cancel),
      .init_accept(init_accept),
      .bits_valid(cabac.bits_valid),
      .bits_ready(cabac.bits_ready),
      .bits_data(cabac.bits_data),
      .bits_count(cabac.bits_count),
      .bits_end(cabac.bits_end),
      .bits_used(cabac.bits_used),
      .bits_release(cabac.bits_release),
      .stop_taken(stop_taken_q),
      .stop_engine(stop_engine),
      .used(used),
      .bits(bits),
      .bits_ok(bits_ok),
      .fits_count(fits_count),
      .fits_avail(fits_avail),
      .buffer_q(buffer_q),
      .buffer_count_q(buffer_count_q),
      .buffer_end_q(buffer_end_q),
      .lent_q(lent_q),
      .take(take)
  );

  // Decision datapath
  logic step_bin0;
  logic step_bin1;
  logic step_two;
  logic step_byp;
  logic step_byp_bin;
  range_t step_range;
  range_t step_offset;
  logic [4:0] step_used;

  ntv_cabac_step u_step (
      .range(range_q),
      .offset(offset_q),
      .bits(bits),
      .opt0(step_q.opt0.prob),
      .opt1_if0(step_q.opt1_if0.prob),
      .opt1_if1(step_q.opt1_if1.prob),
      .two_if0(step_q.desc.two_if0),
      .two_if1(step_q.desc.two_if1),
      .fuse(step_q.desc.fuse),
      .bin0(step_bin0),
      .bin1(step_bin1),
      .two(step_two),
      .byp(step_byp),
      .byp_bin(step_byp_bin),
      .range_next(step_range),
      .offset_next(step_offset),
      .used(step_used)
  );

  // Request fields and the cache rows they need
  req_t req_in;
  req_t req_q;
  logic all_hit;

  ntv_cabac_request #(
      .LINES(LINES)
  ) u_request (
      .clk(clk),
      .req_op(cabac.req_op),
      .req_ctx0(cabac.req_ctx0),
      .req_ctx1_if0(cabac.req_ctx1_if0),
      .req_ctx1_if1(cabac.req_ctx1_if1),
      .req_two_if0(cabac.req_two_if0),
      .req_two_if1(cabac.req_two_if1),
      .req_block_cat(cabac.req_block_cat),
      .req_max_coef(cabac.req_max_coef),
      .req_field(cabac.req_field),
      .req_accept(req_accept),
      .idle(ctrl_q.phase == PH_IDLE),
      .req_in(req_in),
      .req_q(req_q),
      .line_valid(line_valid),
      .line_tag(line_tag),
      .all_hit(all_hit),
      .fill_row(fill_row),
      .fill_keep(fill_keep)
  );

  // Outcomes of the current step, prepared ahead of the bins. An idle engine prepares the first
  // step from the request it is offered, and every other step comes from registers.
  move_t [3:0] moves;
  step_t [3:0] next_steps;
  fwd_t [3:0] fwds;
  step_t start_step;
  step_t resume_step;
  move_t suffix_move;
  ctrl_t resume_ctrl;

  assign resume_ctrl = (ctrl_q.phase == PH_RFILL) ? start_ctrl(req_q) : ctrl_q;

  ntv_cabac_prep #(
      .LINES(LINES)
  ) u_prep (
      .ctrl(ctrl_q),
      .step(step_q),
      .resume_ctrl(resume_ctrl),
      .req(req_q),
      .start_req(req_in),
      .stack_top(stack_q[POS_W'(stack_count_q-1'b1)]),
      .stack_empty(stack_count_q == '0),
      .line_valid(line_valid),
      .line_tag(line_tag),
      .line_data(line_data),
      .moves(moves),
      .next_steps(next_steps),
      .fwds(fwds),
      .start_step(start_step),
      .resume_step(resume_step),
      .suffix_move(suffix_move)
  );

  // Coefficient queue
  logic fail;
  logic ceiling_hit;
  logic coef_push;
  logic coef_push_ready;
  logic [COEF_W-1:0] coef_push_data;
  logic [COEF_W-1:0] coef_pop_data;
  logic [$clog2(COEF_DEPTH+1)-1:0] coef_fill;
  logic coef_rst_n;

  // Drop the coefficients of a block cut short by an error at the next init, or at once on a cancel
  assign coef_rst_n = rst_n && !(init_accept && err_q) && !cabac.cancel;

  ntv_fifo #(
      .WIDTH(COEF_W),
      .DEPTH(COEF_DEPTH)
  ) u_coef_fifo (
      .clk(clk),
      .rst_n(coef_rst_n),
      .in_valid(coef_push && !fail && !ceiling_hit && !cabac.cancel),
      .in_ready(coef_push_ready),
      .in_data(coef_push_data),
      .out_valid(cabac.coef_valid),
      .out_ready(cabac.coef_ready),
      .out_data(coef_pop_data),
      .count(coef_fill)
  );

  assign cabac.coef_index = coef_pop_data[COEF_W-1-:POS_W];
  assign cabac.coef_level = coef_pop_data[16:1];
  assign cabac.coef_last  = coef_pop_data[0];

  // Handshakes
  // Both readies are registers, so nothing is taken in a cancel cycle whatever they show
  logic init_ready_q;
  logic req_ready_q;
  logic store_free;

  assign cabac.init_ready = rst_n && init_ready_q;
  assign cabac.req_ready = rst_n && req_ready_q;
  assign init_accept = cabac.init_valid && cabac.init_ready && !cabac.cancel;
  assign req_accept = cabac.req_valid && cabac.req_ready && !cabac.cancel;

  // An init waits for the store to finish a fill or an init that a cancel or an error left behind.
  // The store turns busy only on a fill or an init start, so it is free next cycle without them.
  assign store_free = !fill_busy && !fill_req && !store_init_start;

  assign store_init_start = init_accept && !cabac.init_engine_only;
  assign store_init_table = (cabac.init_slice_type == SLICE_I) ? 2'd0 :
      ((cabac.init_idc == 2'd3) ? 2'd1 : cabac.init_idc + 2'd1);
  assign store_init_qp = cabac.init_qp;

  // Bypass runs and suffixes
  logic suffix_start;
  suf_mode_e suffix_mode;
  logic suffix_advance;
  suf_mode_e suffix_mode_q;
  logic [2:0] suffix_lanes;
  range_t suffix_offset;
  logic suffix_finish;
  logic suffix_overflow;
  logic [15:0] suffix_value;
  logic [16:0] suffix_level_abs;
  logic suffix_level_sign;
  logic [15:0] suffix_bins;
  logic [4:0] suffix_taken;

  ntv_cabac_suffix u_suffix (
      .clk(clk),
      .rst_n(rst_n),
      .start(suffix_start),
      .start_mode(suffix_mode),
      .start_count((suffix_mode == SUF_LEVEL) ? 5'd0 : cabac.req_count),
      .advance(suffix_advance),
      .commit(!fail && !ceiling_hit),
      .range(range_q),
      .offset(offset_q),
      .bits(bits[WINDOW_NEED-1-:4]),
      .mode(suffix_mode_q),
      .lanes(suffix_lanes),
      .offset_next(suffix_offset),
      .finish(suffix_finish),
      .overflow(suffix_overflow),
      .value(suffix_value),
      .level_abs(suffix_level_abs),
      .level_sign(suffix_level_sign),
      .bypass_bins(suffix_bins),
      .taken(suffix_taken)
  );

  // Loop state
  logic level_phase;
  logic [2:0] bins_now;
  logic [2:0] coef_bins_now;
  logic [1:0] step_update_en;
  logic [1:0] outcome;
  logic term_stop;

  ctrl_t ctrl_d;
  step_t step_d;
  logic armed_d;
  logic live_d;
  logic stop_taken_d;
  range_t range_d;
  range_t offset_d;
  logic push;
  logic [POS_W-1:0] push_pos;
  logic pop;
  logic rsp_d;
  logic [15:0] rsp_bins_d;
  logic [4:0] rsp_count_d;
  logic [15:0] rsp_value_d;

  assign level_phase = (ctrl_q.phase == PH_LVL) ||
      ((ctrl_q.phase == PH_SUF) && (suffix_mode_q == SUF_LEVEL));
  assign outcome = {step_bin0, step_two && step_bin1};

  always_comb begin
    range_t term_range;
    move_t  move;

    ctrl_d = ctrl_q;
    step_d = step_q;
    armed_d = armed_q;
    live_d = live_q;
    stop_taken_d = stop_taken_q;
    range_d = range_q;
    offset_d = offset_q;
    push = 1'b0;
    suffix_start = 1'b0;
    suffix_mode = SUF_BYPASS;
    suffix_advance = 1'b0;
    push_pos = '0;
    pop = 1'b0;
    rsp_d = 1'b0;
    rsp_bins_d = rsp_bins_q;
    rsp_count_d = rsp_count_q;
    rsp_value_d = rsp_value_q;
    coef_push = 1'b0;
    coef_push_data = '0;
    step_update_en = '0;
    update_ctx = '0;
    update_value = '0;
    fill_req = 1'b0;
    used = '0;
    bins_now = '0;
    coef_bins_now = '0;
    fail = 1'b0;
    term_stop = 1'b0;
    move = '0;
    term_range = range_q - 9'd2;

    case (ctrl_q.phase)
      PH_IDLE: begin
        if (req_accept) begin
          armed_d = 1'b0;
          rsp_bins_d = '0;
          rsp_value_d = '0;
          case (cabac.req_op)
            CABAC_DECISION: begin
              ctrl_d.phase = PH_DEC;
              step_d = start_step;
              armed_d = all_hit;
            end
            CABAC_TERMINATE: ctrl_d.phase = PH_TERM;
            CABAC_BYPASS: begin
              ctrl_d.phase = PH_SUF;
              suffix_start = 1'b1;
              suffix_mode = SUF_BYPASS;
              fail = (cabac.req_count == '0) || (cabac.req_count > 5'(BYPASS_MAX));
            end
            CABAC_UEG_SUFFIX: begin
              ctrl_d.phase = PH_SUF;
              suffix_start = 1'b1;
              suffix_mode = SUF_UEG;
              fail = (cabac.req_count > 5'(UEG_K_MAX));
            end
            CABAC_RESIDUAL: begin
              ctrl_d = all_hit ? start_ctrl(req_in) : ctrl_q;
              ctrl_d.phase = all_hit ? ctrl_d.phase : PH_RFILL;
              step_d = start_step;
              armed_d = all_hit;
              fail = (cabac.req_block_cat > 4'd5) || (cabac.req_max_coef == '0) ||
                  (cabac.req_max_coef > 7'd64);
            end
            default: fail = 1'b1;
          endcase
        end
      end

      // Read the first nine bits
      PH_START: begin
        if (bits_ok) begin
          used = 5'd9;
          range_d = 9'd510;
          offset_d = bits[WINDOW_NEED-1-:RANGE_W];
          live_d = 1'b1;
          ctrl_d.phase = engine_only_q ? PH_IDLE : PH_INIT;
          fail = (bits[WINDOW_NEED-1-:RANGE_W] >= 9'd510);
        end
      end

      PH_INIT: begin
        if (!store_init_busy) begin
          ctrl_d.phase = PH_IDLE;
        end
      end

      PH_TERM: begin
        if (bits_ok) begin
          bins_now = 3'd1;
          rsp_d = 1'b1;
          rsp_count_d = 5'd1;
          ctrl_d.phase = PH_IDLE;
          if (offset_q >= term_range) begin
            rsp_bins_d = 16'd1;
            range_d = term_range;
            live_d = 1'b0;
            term_stop = 1'b1;
          end else begin
            rsp_bins_d = 16'd0;
            if (!term_range[8]) begin
              range_d = {term_range[7:0], 1'b0};
              offset_d = {offset_q[7:0], bits[WINDOW_NEED-1]};
              used = 5'd1;
            end else begin
              range_d = term_range;
            end
          end
        end
      end

      // Fill the residual block's rows, then prepare its first step
      PH_RFILL: begin
        if (!all_hit) begin
          fill_req = !fill_busy;
        end else if (!fill_busy) begin
          ctrl_d  = start_ctrl(req_q);
          step_d  = resume_step;
          armed_d = 1'b1;
        end
      end

      PH_SUF: begin
        if (bits_ok && (!level_phase || coef_push_ready)) begin
          suffix_advance = 1'b1;
          coef_bins_now = (suffix_mode_q == SUF_LEVEL) ? suffix_lanes : '0;
          used = 5'(suffix_lanes);
          bins_now = suffix_lanes;
          offset_d = suffix_offset;
          fail = suffix_overflow;

          // Finish the suffix
          if (suffix_finish) begin
            case (suffix_mode_q)
              SUF_LEVEL: begin
                fail = fail || (suffix_level_abs > 17'(LEVEL_MAX + 1)) ||
                    ((suffix_level_abs == 17'(LEVEL_MAX + 1)) && !suffix_level_sign);
                coef_push = 1'b1;
                coef_push_data = {
                  ctrl_q.pos,
                  suffix_level_sign ? -suffix_level_abs[15:0] : suffix_level_abs[15:0],
                  stack_count_q == '0
                };
                move = suffix_move;
                ctrl_d = move.ctrl;
                pop = move.pop;
                armed_d = 1'b0;
              end
              SUF_UEG: begin
                rsp_d = 1'b1;
                rsp_value_d = suffix_value;
                rsp_count_d = suffix_taken;
                ctrl_d.phase = PH_IDLE;
              end
              default: begin
                rsp_d = 1'b1;
                rsp_bins_d = suffix_bins;
                rsp_count_d = suffix_taken;
                ctrl_d.phase = PH_IDLE;
              end
            endcase
          end
        end
      end

      PH_ERR: begin
      end

      // Context-coded steps
      default: begin
        if (!armed_q) begin
          if (ctrl_q.phase == PH_DEC && !all_hit) begin
            fill_req = !fill_busy;
          end else if (!fill_busy) begin
            step_d  = resume_step;
            armed_d = 1'b1;
          end
        end else if (bits_ok && (!level_phase || coef_push_ready)) begin
          used = step_used;
          range_d = step_range;
          offset_d = step_offset;
          bins_now = 3'd1 + 3'(step_two) + 3'(step_byp);

          // coded_block_flag counts with the other bins
          if (ctrl_q.phase == PH_CBF) begin
            coef_bins_now = 3'(step_two);
          end else if (ctrl_q.phase != PH_DEC) begin
            coef_bins_now = bins_now;
          end

          // Write back the updated contexts
          step_update_en[0] = fwds[outcome].en0;
          update_ctx[0] = fwds[outcome].ctx0;
          update_value[0] = fwds[outcome].value0;
          step_update_en[1] = fwds[outcome].en1;
          update_ctx[1] = fwds[outcome].ctx1;
          update_value[1] = fwds[outcome].value1;

          if (ctrl_q.phase == PH_DEC) begin
            rsp_d = 1'b1;
            rsp_bins_d = {14'd0, step_bin1 && step_two, step_bin0};
            rsp_count_d = step_two ? 5'd2 : 5'd1;
            ctrl_d.phase = PH_IDLE;
          end else begin
            // Answer a coded_block_flag, and end the request when it is 0
            if (ctrl_q.phase == PH_CBF) begin
              rsp_d = 1'b1;
              rsp_bins_d = {15'd0, step_bin0};
              rsp_count_d = 5'd1;
            end
            move = moves[outcome];
            ctrl_d = move.ctrl;
            step_d = next_steps[outcome];
            push = move.push;
            push_pos = move.push_pos;
            pop = move.pop;
            coef_push = move.emit;
            coef_push_data = {
              ctrl_q.pos, step_byp_bin ? -move.emit_abs : move.emit_abs, stack_count_q == '0
            };
            if (move.to_suffix) begin
              suffix_start = 1'b1;
              suffix_mode  = SUF_LEVEL;
            end
          end
        end
      end
    endcase

    // Drop the prepared step with the request
    if (ctrl_d.phase == PH_IDLE || ctrl_d.phase == PH_SUF) begin
      armed_d = 1'b0;
    end

    // Stop at a read past the end of the slice data
    if (!fits_avail[used]) begin
      fail = 1'b1;
    end
    if (!fits_count[used]) begin
      stop_taken_d = 1'b1;
    end
  end

  // A failing or cancelled step changes no context and takes no bits
  assign update_en   = (fail || ceiling_hit || cabac.cancel) ? 2'b00 : step_update_en;

  assign stop_engine = fail || ceiling_hit || term_stop;

  // Bin ceiling per macroblock
  logic [BIN_COUNT_W-1:0] coef_bins_d;
  logic [BIN_COUNT_W-1:0] other_bins_d;

  always_comb begin
    coef_bins_d = cabac.mb_start ? '0 : coef_bins_q;
    other_bins_d = cabac.mb_start ? '0 : other_bins_q;
    coef_bins_d = coef_bins_d + BIN_COUNT_W'(coef_bins_now);
    other_bins_d = other_bins_d + BIN_COUNT_W'(bins_now - coef_bins_now);
    ceiling_hit = (coef_bins_d > BIN_COUNT_W'(MB_COEF_BIN_CEILING)) ||
        (other_bins_d > BIN_COUNT_W'(MB_OTHER_BIN_CEILING));
  end

  // Register the engine state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_ready_q <= 1'b0;
      req_ready_q <= 1'b0;
      ctrl_q <= '0;
      armed_q <= 1'b0;
      live_q <= 1'b0;
      err_q <= 1'b0;
      stop_taken_q <= 1'b0;
      range_q <= 9'd510;
      offset_q <= '0;
      engine_only_q <= 1'b0;
      stack_count_q <= '0;
      coef_bins_q <= '0;
      other_bins_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_bins_q <= '0;
      rsp_count_q <= '0;
      rsp_value_q <= '0;
    end else if (cabac.cancel) begin
      // Idle and not live, so only an init is taken next
      init_ready_q <= store_free;
      req_ready_q <= 1'b0;
      ctrl_q <= '0;
      armed_q <= 1'b0;
      live_q <= 1'b0;
      err_q <= 1'b0;
      stop_taken_q <= 1'b0;
      stack_count_q <= '0;
      coef_bins_q <= '0;
      other_bins_q <= '0;
      rsp_valid_q <= 1'b0;
    end else if (init_accept) begin
      init_ready_q <= 1'b0;
      req_ready_q <= 1'b0;
      ctrl_q <= '0;
      ctrl_q.phase <= PH_START;
      armed_q <= 1'b0;
      live_q <= 1'b0;
      err_q <= 1'b0;
      stop_taken_q <= 1'b0;
      engine_only_q <= cabac.init_engine_only;
      stack_count_q <= '0;
      coef_bins_q <= coef_bins_d;
      other_bins_q <= other_bins_d;
      rsp_valid_q <= 1'b0;
    end else if (fail || ceiling_hit) begin
      init_ready_q <= store_free;
      req_ready_q <= 1'b0;
      ctrl_q.phase <= PH_ERR;
      armed_q <= 1'b0;
      live_q <= 1'b0;
      err_q <= 1'b1;
      coef_bins_q <= coef_bins_d;
      other_bins_q <= other_bins_d;
      rsp_valid_q <= 1'b0;
    end else begin
      init_ready_q <= store_free && ((ctrl_d.phase == PH_IDLE) || (ctrl_d.phase == PH_ERR));
      req_ready_q <= (ctrl_d.phase == PH_IDLE) && live_d && !err_q;
      ctrl_q <= ctrl_d;
      armed_q <= armed_d;
      live_q <= live_d;
      stop_taken_q <= stop_taken_d;
      range_q <= range_d;
      offset_q <= offset_d;
      if (push) begin
        stack_count_q <= stack_count_q + 1'b1;
      end else if (pop) begin
        stack_count_q <= stack_count_q - 1'b1;
      end
      coef_bins_q  <= coef_bins_d;
      other_bins_q <= other_bins_d;
      rsp_valid_q  <= rsp_d;
      rsp_bins_q   <= rsp_bins_d;
      rsp_count_q  <= rsp_count_d;
      rsp_value_q  <= rsp_value_d;
    end
  end

  // Prepared step and position stack
  always_ff @(posedge clk) begin
    step_q <= step_d;
    if (push) begin
      stack_q[stack_count_q[POS_W-1:0]] <= push_pos;
    end
  end

  // Outputs
  assign cabac.rsp_valid = rsp_valid_q;
  assign cabac.rsp_bins = rsp_bins_q;
  assign cabac.rsp_count = rsp_count_q;
  assign cabac.rsp_value = rsp_value_q;
  assign cabac.err = err_q;

endmodule
