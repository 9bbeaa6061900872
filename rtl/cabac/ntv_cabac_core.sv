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
  localparam int unsigned NEED_ROWS = 9;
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
  req_t req_q;
  logic engine_only_q;
  logic [POS_W-1:0] stack_q[64];
  logic [POS_W:0] stack_count_q;
  logic [BIN_COUNT_W-1:0] coef_bins_q;
  logic [BIN_COUNT_W-1:0] other_bins_q;
  logic rsp_valid_q;
  logic [15:0] rsp_bins_q;
  logic [4:0] rsp_count_q;
  logic [15:0] rsp_value_q;

  // Bit buffer. Bits past buffer_count are zero, apart from the stop bit after the last word.
  logic [BUF_BITS-1:0] buffer_q;
  logic [BUF_COUNT_W-1:0] buffer_count_q;
  logic buffer_end_q;
  logic lent_q;
  logic bits_ready_q;
  logic [USED_W-1:0] bits_used_q;
  logic bits_release_q;
  logic [WINDOW_NEED-1:0] bits;
  logic [BUF_COUNT_W-1:0] bits_avail;
  logic bits_ok;
  logic take;

  assign bits = buffer_q[BUF_BITS-1-:WINDOW_NEED];
  assign bits_avail = buffer_count_q + BUF_COUNT_W'(buffer_end_q && !stop_taken_q);
  assign bits_ok = buffer_end_q || (buffer_count_q >= BUF_COUNT_W'(WINDOW_NEED));

  // Decode the bit counts that fit the buffer ahead of the step, so that the late step result
  // only selects
  logic [31:0] fits_count;
  logic [31:0] fits_avail;

  always_comb begin
    for (int amount = 0; amount < 32; amount++) begin
      fits_count[amount] = (BUF_COUNT_W'(amount) <= buffer_count_q);
      fits_avail[amount] = (BUF_COUNT_W'(amount) <= bits_avail);
    end
  end

  // Cache row lookup
  function automatic logic cache_hit(logic [ROW_ADDR_W-1:0] row);
    logic hit;
    hit = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      hit = hit | (line_valid[line] && (line_tag[line] == row));
    end
    return hit;
  endfunction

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

  // Request fields; an idle engine prepares from the request it is offered
  req_t req_in;
  req_t req_now;

  always_comb begin
    req_in.op = cabac.req_op;
    req_in.ctx0 = cabac.req_ctx0;
    req_in.ctx1_if0 = cabac.req_ctx1_if0;
    req_in.ctx1_if1 = cabac.req_ctx1_if1;
    req_in.two_if0 = cabac.req_two_if0;
    req_in.two_if1 = cabac.req_two_if1;
    req_in.cat3 = (cabac.req_block_cat == 4'd3);
    req_in.cat5 = (cabac.req_block_cat == 4'd5);
    req_in.field = cabac.req_field;
    req_in.last_pos = POS_W'(cabac.req_max_coef - 7'd1);
    if (cabac.req_block_cat == 4'd5) begin
      req_in.sig_base  = cabac.req_field ? SIG8X8_FIELD_BASE : SIG8X8_FRAME_BASE;
      req_in.last_base = cabac.req_field ? LAST8X8_FIELD_BASE : LAST8X8_FRAME_BASE;
      req_in.abs_base  = ABS8X8_BASE;
    end else begin
      req_in.sig_base = (cabac.req_field ? SIG_FIELD_BASE : SIG_FRAME_BASE) +
          cat_offset(cabac.req_block_cat);
      req_in.last_base = (cabac.req_field ? LAST_FIELD_BASE : LAST_FRAME_BASE) +
          cat_offset(cabac.req_block_cat);
      req_in.abs_base = ABS_BASE + abs_cat_offset(cabac.req_block_cat);
    end
  end

  assign req_now = (ctrl_q.phase == PH_IDLE) ? req_in : req_q;

  // Outcomes of the current step, prepared ahead of the bins
  move_t [3:0] moves;
  step_t [3:0] next_steps;
  fwd_t [3:0] fwds;
  step_t prep_step;
  move_t suffix_move;
  ctrl_t start_ctrl;
  ctrl_t prep_ctrl;

  // Start a residual block at its first map position or at its only coefficient
  always_comb begin
    start_ctrl = '0;
    start_ctrl.phase = (req_now.last_pos == '0) ? PH_LVL : PH_SIG;
  end

  always_comb begin
    prep_ctrl = ctrl_q;
    if (ctrl_q.phase == PH_RFILL) begin
      prep_ctrl = start_ctrl;
    end else if (ctrl_q.phase == PH_IDLE) begin
      prep_ctrl = (cabac.req_op == CABAC_RESIDUAL) ? start_ctrl : '0;
      if (cabac.req_op == CABAC_DECISION) prep_ctrl.phase = PH_DEC;
    end
  end

  ntv_cabac_prep #(
      .LINES(LINES)
  ) u_prep (
      .ctrl(ctrl_q),
      .step(step_q),
      .prep_ctrl(prep_ctrl),
      .cat3(req_now.cat3),
      .cat5(req_now.cat5),
      .field(req_now.field),
      .last_pos(req_now.last_pos),
      .sig_base(req_now.sig_base),
      .last_base(req_now.last_base),
      .abs_base(req_now.abs_base),
      .req_ctx0(req_now.ctx0),
      .req_ctx1_if0(req_now.ctx1_if0),
      .req_ctx1_if1(req_now.ctx1_if1),
      .req_two_if0(req_now.two_if0),
      .req_two_if1(req_now.two_if1),
      .stack_top(stack_q[POS_W'(stack_count_q-1'b1)]),
      .stack_empty(stack_count_q == '0),
      .line_valid(line_valid),
      .line_tag(line_tag),
      .line_data(line_data),
      .moves(moves),
      .next_steps(next_steps),
      .fwds(fwds),
      .prep_step(prep_step),
      .suffix_move(suffix_move)
  );

  // Rows the current request needs in the cache
  logic [NEED_ROWS-1:0][ROW_ADDR_W-1:0] need_row;
  logic [NEED_ROWS-1:0] need_en;
  logic [NEED_ROWS-1:0] need_miss;
  logic all_hit;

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
      need_en = '1;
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

  // Offsets that reach every row of the map contexts; chroma DC uses three
  function automatic cabac_ctx_t map_span(int part);
    if (req_now.cat3) return (part == 0) ? 10'd0 : 10'd2;
    return 10'(7 * part);
  endfunction

  // Coefficient queue
  logic fail;
  logic ceiling_hit;
  logic coef_push;
  logic coef_push_ready;
  logic [COEF_W-1:0] coef_push_data;
  logic [COEF_W-1:0] coef_pop_data;
  logic [$clog2(COEF_DEPTH+1)-1:0] coef_fill;
  logic coef_rst_n;
  logic init_accept;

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
  logic req_accept;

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
  logic [4:0] used;
  logic [2:0] bins_now;
  logic coef_bins_now;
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
    coef_bins_now = 1'b0;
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
              step_d = prep_step;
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
              ctrl_d = all_hit ? start_ctrl : ctrl_q;
              ctrl_d.phase = all_hit ? start_ctrl.phase : PH_RFILL;
              step_d = prep_step;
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
          ctrl_d  = start_ctrl;
          step_d  = prep_step;
          armed_d = 1'b1;
        end
      end

      PH_SUF: begin
        if (bits_ok && (!level_phase || coef_push_ready)) begin
          suffix_advance = 1'b1;
          coef_bins_now = (suffix_mode_q == SUF_LEVEL);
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
            step_d  = prep_step;
            armed_d = 1'b1;
          end
        end else if (bits_ok && (!level_phase || coef_push_ready)) begin
          used = step_used;
          range_d = step_range;
          offset_d = step_offset;
          bins_now = 3'd1 + 3'(step_two) + 3'(step_byp);
          coef_bins_now = (ctrl_q.phase != PH_DEC);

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
  assign update_en = (fail || ceiling_hit || cabac.cancel) ? 2'b00 : step_update_en;

  // Bits taken from the slice data; the stop bit is not counted
  logic [USED_W-1:0] consumed;
  logic [WORD_BITS:0] word_ext;
  logic [BUF_BITS+WORD_BITS-1:0] joined;
  logic [BUF_BITS+WORD_BITS-1:0] moved;
  logic [BUF_BITS-1:0] shifted;
  logic unused_moved;
  logic [BUF_COUNT_W-1:0] buffer_count_d;
  logic [BUF_COUNT_W-1:0] count_after_take;
  logic stop_engine;

  assign consumed = fits_count[used] ? used : USED_W'(buffer_count_q);
  assign take = cabac.bits_valid && bits_ready_q && !cabac.cancel && !init_accept;
  assign stop_engine = fail || ceiling_hit || term_stop;

  // Place the new word and its stop bit behind the buffered bits ahead of the step, then shift
  // by the step's bit count, which arrives last
  assign word_ext = {cabac.bits_data, 1'b0} |
      (cabac.bits_end ? ((WORD_BITS + 1)'(1) << (6'(WORD_BITS) - cabac.bits_count)) : '0);
  assign joined = {buffer_q, WORD_BITS'(0)} |
      (take ? ({word_ext, (BUF_BITS - 1)'(0)} >> buffer_count_q) : '0);
  assign moved = joined << used;
  assign shifted = moved[BUF_BITS+WORD_BITS-1-:BUF_BITS];
  assign unused_moved = ^moved[WORD_BITS-1:0];
  assign count_after_take = buffer_count_q + (take ? BUF_COUNT_W'(cabac.bits_count) : '0);
  assign buffer_count_d = count_after_take - BUF_COUNT_W'(consumed);

  // Bit buffer and word channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_q <= '0;
      buffer_count_q <= '0;
      buffer_end_q <= 1'b0;
      lent_q <= 1'b0;
      bits_ready_q <= 1'b0;
      bits_used_q <= '0;
      bits_release_q <= 1'b0;
    end else if (cabac.cancel || init_accept) begin
      // The ready rises a cycle after the init, behind the release of the previous slice's bits
      buffer_q <= '0;
      buffer_count_q <= '0;
      buffer_end_q <= 1'b0;
      lent_q <= init_accept;
      bits_ready_q <= 1'b0;
      bits_used_q <= '0;
      bits_release_q <= lent_q;
    end else if (stop_engine) begin
      buffer_q <= '0;
      buffer_count_q <= '0;
      buffer_end_q <= 1'b0;
      lent_q <= 1'b0;
      bits_ready_q <= 1'b0;
      bits_used_q <= consumed;
      bits_release_q <= lent_q;
    end else begin
      buffer_q <= shifted;
      buffer_count_q <= buffer_count_d;
      if (take && cabac.bits_end) begin
        buffer_end_q <= 1'b1;
      end
      bits_ready_q <= lent_q && (count_after_take < BUF_COUNT_W'(WORD_BITS));
      bits_used_q <= consumed;
      bits_release_q <= 1'b0;
    end
  end

  assign cabac.bits_ready = rst_n && bits_ready_q;
  assign cabac.bits_used = bits_used_q;
  assign cabac.bits_release = bits_release_q;

  // Bin ceiling per macroblock
  logic [BIN_COUNT_W-1:0] coef_bins_d;
  logic [BIN_COUNT_W-1:0] other_bins_d;

  always_comb begin
    coef_bins_d  = cabac.mb_start ? '0 : coef_bins_q;
    other_bins_d = cabac.mb_start ? '0 : other_bins_q;
    if (coef_bins_now) begin
      coef_bins_d = coef_bins_d + BIN_COUNT_W'(bins_now);
    end else begin
      other_bins_d = other_bins_d + BIN_COUNT_W'(bins_now);
    end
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

  // Request fields and the prepared step
  always_ff @(posedge clk) begin
    if (req_accept) begin
      req_q <= req_in;
    end
    step_q <= step_d;
    if (push) begin
      stack_q[stack_count_q[POS_W-1:0]] <= push_pos;
    end
  end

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

  // Outputs
  assign cabac.rsp_valid = rsp_valid_q;
  assign cabac.rsp_bins = rsp_bins_q;
  assign cabac.rsp_count = rsp_count_q;
  assign cabac.rsp_value = rsp_value_q;
  assign cabac.err = err_q;

endmodule
