// CABAC syntax element sequencer
module ntv_mbsyn_cabac
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
  import ntv_mbsyn_bins_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // Slice parameters for the engine
    input slice_type_e slice_type,
    input logic [1:0] init_idc,
    input qp_t slice_qp,
    input logic mono,
    input logic field_pic,

    // Element asked for by the macroblock layer or the residual sequencer
    input logic mb_start,
    input logic el_req,
    input el_kind_e el_kind,
    input cabac_nbr_t nbr,
    input logic [1:0] field_inc,
    input logic dqp_prev,
    input logic [3:0] block_cat,
    input logic [1:0] cbf_inc,
    input logic [1:0] ref_inc,
    input logic [1:0] mvd_inc,
    input logic mvd_vertical,

    // Elements that the macroblock layer asks for after the one in flight, one per class of its
    // value, where they are known ahead
    input logic [FOLLOW_CLASSES-1:0] follow_valid,
    input el_kind_e [FOLLOW_CLASSES-1:0] follow_kind,
    input logic [3:0] follow_cat,
    input logic [1:0] follow_cbf_inc,
    output logic first_block_taken,

    // Intra modes that may share a request with the next mode, and a mode ended in the previous
    // response that is handed over in this cycle
    input  logic own_pair,
    input  logic own_pair_again,
    input  logic follow_pair,
    input  logic follow_pair_again,
    output logic mode_pending,

    // Next residual block, requested at once when the current one is empty
    input logic ahead_valid,
    input logic [3:0] ahead_cat,
    input logic [1:0] ahead_cbf_inc,
    input logic [1:0] ahead_cbf_inc_coded,
    output logic ahead_taken,
    input logic coef_hold,
    output logic el_done,
    output logic [16:0] el_code,
    output logic [3:0] el_bits,
    output logic el_error,

    // Coefficients of a residual block
    output logic coef_we,
    output logic [5:0] coef_scan,
    output logic signed [15:0] coef_level,

    // Words lent by the bit reader, passed on to the engine
    input logic engine_bits_valid,
    input logic [31:0] engine_bits_data,
    input logic [5:0] engine_bits_count,
    input logic engine_bits_end,

    ntv_cabac_if.mbsyn cabac
);

  // Drive every modport output here, so the hierarchy above has one driver each
  assign cabac.bits_valid = engine_bits_valid;
  assign cabac.bits_data  = engine_bits_data;
  assign cabac.bits_count = engine_bits_count;
  assign cabac.bits_end   = engine_bits_end;

  typedef enum logic [2:0] {
    E_IDLE,
    E_INIT,
    E_REQ,
    E_WAIT,
    E_COEF
  } e_state_e;

  e_state_e state;
  el_kind_e init_kind;
  seq_t pos_q;
  seq_req_t req_q;
  seq_req_t next_req;
  logic [6:0] coef_total;
  // Category of the block whose coefficients arrive, set when its request is taken
  logic [3:0] cat;

  // Position and request of an element's first bin
  seq_t first_pos;
  seq_req_t first_req;

  always_comb begin
    first_pos = first_position(
      el_kind,
      nbr,
      slice_type,
      field_inc,
      dqp_prev,
      block_cat,
      cbf_inc,
      ref_inc,
      mvd_inc,
      mvd_vertical
    );
    if (el_kind == EL_PRED_MODE) begin
      first_pos.suffix = own_pair;
      first_pos.mvd_y  = own_pair_again;
    end
    first_req = request(first_pos, nbr, mono);
  end

  // First requests of the elements that can follow the one in flight
  seq_t [FOLLOW_CLASSES-1:0] follow_pos;
  seq_req_t [FOLLOW_CLASSES-1:0] follow_req;

  always_comb begin
    for (int index = 0; index < FOLLOW_CLASSES; index++) begin
      follow_pos[index] = first_position(
        follow_kind[index],
        nbr,
        slice_type,
        field_inc,
        dqp_prev,
        follow_cat,
        follow_cbf_inc,
        ref_inc,
        mvd_inc,
        mvd_vertical
      );
      if (follow_kind[index] == EL_PRED_MODE) begin
        follow_pos[index].suffix = follow_pair;
        follow_pos[index].mvd_y  = follow_pair_again;
      end
      follow_req[index] = request(follow_pos[index], nbr, mono);
    end
  end

  // Prepare every outcome of the request in flight, two bins deep
  seq_adv_t [1:0] one_bin;
  seq_cand_t [3:0] cand_d;
  seq_cand_t [3:0] cand_q;
  logic [1:0] current_two;

  logic pair_first;
  seq_t next_mode;
  seq_t next_mode_open;

  always_comb begin
    seq_adv_t second;
    // Only the position is used after the opening flag
    /* verilator lint_off UNUSEDSIGNAL */
    seq_adv_t opened;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int first = 0; first < 2; first++) begin
      one_bin[first] = advance(pos_q, first[0], nbr, mono);
    end
    current_two = {one_bin[1].next.op == CABAC_DECISION, one_bin[0].next.op == CABAC_DECISION} &
        ~{one_bin[1].finish, one_bin[0].finish} & {2{pos_q.op == CABAC_DECISION}};

    // Next intra mode at its flag, and after a flag of 0
    pair_first = (pos_q.kind == EL_PRED_MODE) && (pos_q.bin_index == 7'd0) && pos_q.suffix &&
        (pos_q.op == CABAC_DECISION);
    next_mode = '0;
    next_mode.kind = EL_PRED_MODE;
    next_mode.op = CABAC_DECISION;
    next_mode.ctx = CABAC_CTX_W'(10'd68);
    opened = advance(next_mode, 1'b0, nbr, mono);
    next_mode_open = opened.next;
    for (int outcome = 0; outcome < 4; outcome++) begin
      second = advance(one_bin[outcome/2].next, outcome[0], nbr, mono);
      if (current_two[outcome/2]) begin
        cand_d[outcome].adv = second;
      end else begin
        cand_d[outcome].adv = one_bin[outcome/2];
      end
      cand_d[outcome].req = request(cand_d[outcome].adv.next, nbr, mono);

      // Put the next element in place of an element that ends
      cand_d[outcome].follow = cand_d[outcome].adv.finish && !cand_d[outcome].adv.follow_none &&
          follow_valid[cand_d[outcome].adv.follow_sel] && (pos_q.kind != EL_BLOCK);
      if (cand_d[outcome].follow) begin
        cand_d[outcome].adv.next = follow_pos[cand_d[outcome].adv.follow_sel];
        cand_d[outcome].req = follow_req[cand_d[outcome].adv.follow_sel];
      end

      // After a flag of 1 the second bin is the next mode's flag. A 1 ends that mode as well and
      // goes on to the mode after it, which the pair allowed to exist.
      cand_d[outcome].pair = 1'b0;
      cand_d[outcome].pair_done = 1'b0;
      if (pair_first && (outcome >= 2)) begin
        cand_d[outcome].adv = one_bin[1];
        cand_d[outcome].follow = 1'b0;
        cand_d[outcome].pair = 1'b1;
        cand_d[outcome].pair_done = outcome[0];
        if (outcome[0]) begin
          cand_d[outcome].adv.next = next_mode;
          cand_d[outcome].adv.next.suffix = pos_q.mvd_y;
        end else begin
          cand_d[outcome].adv.next = next_mode_open;
        end
        cand_d[outcome].req = request(cand_d[outcome].adv.next, nbr, mono);
      end
    end
  end

  // First request of the next block, for an empty and for a coded current block, ready before
  // the current block ends
  logic ahead_valid_q;
  seq_t ahead_pos;
  seq_t ahead_pos_q;
  seq_req_t ahead_req_q;
  seq_t ahead_coded_pos;
  seq_t ahead_coded_pos_q;
  seq_req_t ahead_coded_req_q;

  always_comb begin
    ahead_pos = first_position(
      EL_BLOCK,
      nbr,
      slice_type,
      field_inc,
      dqp_prev,
      ahead_cat,
      ahead_cbf_inc,
      ref_inc,
      mvd_inc,
      mvd_vertical
    );
    ahead_coded_pos = first_position(
      EL_BLOCK,
      nbr,
      slice_type,
      field_inc,
      dqp_prev,
      ahead_cat,
      ahead_cbf_inc_coded,
      ref_inc,
      mvd_inc,
      mvd_vertical
    );
  end

  // Coefficients taken from the engine, and the coded_block_flag of 0 that ends a block at once
  logic coef_take;
  logic coef_chain;
  logic block_empty;

  assign coef_take   = (state == E_COEF) && cabac.coef_valid && !coef_hold;
  assign coef_chain  = coef_take && cabac.coef_last && ahead_valid_q;
  assign block_empty = (state == E_COEF) && cabac.rsp_valid && !cabac.rsp_bins[0];

  // Saturate a damaged mvd magnitude, so that the range check rejects it instead of a wrapped value
  logic [16:0] mvd_total;

  assign mvd_total = 17'(pos_q.mvd_abs) + 17'(cabac.rsp_value);

  // Response of the request in flight
  seq_cand_t taken;
  logic decision_rsp;
  logic chain;
  logic follow_taken;

  assign first_block_taken = follow_taken && (taken.adv.next.kind == EL_BLOCK);

  // The second mode of a pair is handed over in the cycle after the response
  logic pair_pending;

  assign mode_pending = pair_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_pending <= 1'b0;
    end else begin
      pair_pending <= !cancel && decision_rsp && taken.pair && taken.pair_done &&
          !(cabac.err && (state != E_IDLE) && (state != E_INIT));
    end
  end

  assign taken = cand_q[{cabac.rsp_bins[0], cabac.rsp_bins[1]}];
  assign decision_rsp = (state == E_WAIT) && cabac.rsp_valid && (pos_q.op != CABAC_BYPASS) &&
      (pos_q.op != CABAC_UEG_SUFFIX);

  // The next request goes out in the cycle of the response
  always_comb begin
    chain = 1'b0;
    next_req = req_q;
    ahead_taken = 1'b0;
    follow_taken = 1'b0;
    if (coef_chain) begin
      chain = 1'b1;
      ahead_taken = 1'b1;
      next_req = ahead_coded_req_q;
    end else if (block_empty) begin
      chain = ahead_valid_q;
      ahead_taken = ahead_valid_q;
      next_req = ahead_req_q;
    end else if ((state == E_WAIT) && cabac.rsp_valid) begin
      if (pos_q.op == CABAC_UEG_SUFFIX) begin
        chain = 1'b1;
        next_req = '0;
        next_req.op = CABAC_BYPASS;
      end else if (decision_rsp && (!taken.adv.finish || taken.follow || taken.pair)) begin
        chain = 1'b1;
        follow_taken = taken.follow;
        next_req = taken.req;
      end
    end
  end

  // Drive req_field from a register of its own, a cycle behind the field flag. The flag is set
  // at least a cycle before the first RESIDUAL request of a macroblock, and the flag itself
  // fans out across the unit, so it would reach the port late.
  logic field_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field_q <= 1'b0;
    end else begin
      field_q <= field_pic;
    end
  end

  // Requests
  assign cabac.mb_start = mb_start;
  assign cabac.cancel = cancel;
  assign cabac.init_valid = (state == E_INIT);
  assign cabac.init_slice_type = slice_type;
  assign cabac.init_idc = init_idc;
  assign cabac.init_qp = slice_qp;
  assign cabac.init_engine_only = (init_kind == EL_REINIT);
  assign cabac.req_valid = (state == E_REQ) || chain;
  assign cabac.req_op = next_req.op;
  assign cabac.req_ctx0 = next_req.ctx0;
  assign cabac.req_ctx1_if0 = next_req.ctx1_if0;
  assign cabac.req_ctx1_if1 = next_req.ctx1_if1;
  assign cabac.req_two_if0 = next_req.two_if0;
  assign cabac.req_two_if1 = next_req.two_if1;
  assign cabac.req_count = (next_req.op == CABAC_UEG_SUFFIX) ? 5'd3 : 5'd1;
  assign cabac.req_block_cat = next_req.cat;
  assign cabac.req_max_coef = cat_max_coef(next_req.cat);
  assign cabac.req_field = field_q;
  assign cabac.coef_ready = (state == E_COEF) && !coef_hold;

  // Coefficients at their scan index; AC blocks start at position 1
  assign coef_we = coef_take;
  assign coef_scan = cabac.coef_index + 6'(((cat == 4'd1) || (cat == 4'd4)) ? 1 : 0);
  assign coef_level = cabac.coef_level;

  // An error of the previous slice stays set until the init
  assign el_error = cabac.err && (state != E_INIT) && !(el_req && (el_kind inside {EL_INIT, EL_REINIT}));

  always_comb begin
    el_done = 1'b0;
    el_code = taken.adv.code;
    el_bits = taken.adv.bits;
    case (state)
      E_INIT: el_done = cabac.init_ready && !cancel;
      E_WAIT: begin
        if (pos_q.op == CABAC_BYPASS) begin
          // Sign of a nonzero mvd, mapped like se(v)
          el_done = cabac.rsp_valid;
          el_code = cabac.rsp_bins[0] ? {pos_q.mvd_abs, 1'b0} : ({pos_q.mvd_abs, 1'b0} - 17'd1);
        end else begin
          el_done = decision_rsp && taken.adv.finish;
        end
      end
      E_COEF: begin
        el_done = (coef_take && cabac.coef_last) || block_empty;
        el_code = block_empty ? '0 : (17'(coef_total) + 17'd1);
        el_bits = '0;
      end
      default: begin
      end
    endcase
    if (pair_pending) begin
      el_done = 1'b1;
      el_bits = 4'b1000;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= E_IDLE;
      init_kind <= EL_INIT;
      pos_q <= '0;
      req_q <= '0;
      cand_q <= '0;
      coef_total <= '0;
      cat <= '0;
      ahead_valid_q <= 1'b0;
      ahead_pos_q <= '0;
      ahead_req_q <= '0;
      ahead_coded_pos_q <= '0;
      ahead_coded_req_q <= '0;
    end else begin
      cand_q <= cand_d;
      ahead_valid_q <= ahead_valid;
      ahead_pos_q <= ahead_pos;
      ahead_req_q <= request(ahead_pos, nbr, mono);
      ahead_coded_pos_q <= ahead_coded_pos;
      ahead_coded_req_q <= request(ahead_coded_pos, nbr, mono);
      if (cabac.req_valid && cabac.req_ready && !cancel) begin
        cat <= next_req.cat;
      end
      // Leave a request that an engine error will never take offered until the cancel that
      // follows the error, because only cancel may withdraw a request
      if (cancel || (cabac.err && !cabac.req_valid && (state != E_IDLE) && (state != E_INIT))) begin
        state <= E_IDLE;
      end else begin
        case (state)
          E_IDLE: begin
            if (el_req) begin
              init_kind <= el_kind;
              pos_q <= first_pos;
              req_q <= first_req;
              coef_total <= '0;
              state <= ((el_kind == EL_INIT) || (el_kind == EL_REINIT)) ? E_INIT : E_REQ;
            end
          end

          E_INIT: begin
            if (cabac.init_ready) begin
              state <= E_IDLE;
            end
          end

          E_REQ: begin
            if (cabac.req_ready) begin
              state <= (req_q.op == CABAC_RESIDUAL) ? E_COEF : E_WAIT;
            end
          end

          E_WAIT: begin
            if (cabac.rsp_valid) begin
              if (chain) begin
                req_q <= next_req;
                if (pos_q.op == CABAC_UEG_SUFFIX) begin
                  pos_q.mvd_abs <= mvd_total[16] ? '1 : mvd_total[15:0];
                  pos_q.op <= CABAC_BYPASS;
                end else begin
                  pos_q <= taken.adv.next;
                  if (first_block_taken) begin
                    coef_total <= '0;
                  end
                end
                if (!cabac.req_ready) begin
                  state <= E_REQ;
                end else if (next_req.op == CABAC_RESIDUAL) begin
                  state <= E_COEF;
                end
              end else begin
                state <= E_IDLE;
              end
            end
          end

          E_COEF: begin
            if (coef_chain || (block_empty && ahead_valid_q)) begin
              req_q <= next_req;
              pos_q <= coef_chain ? ahead_coded_pos_q : ahead_pos_q;
              coef_total <= '0;
              if (!cabac.req_ready) begin
                state <= E_REQ;
              end
            end else if (block_empty) begin
              state <= E_IDLE;
            end else if (coef_take) begin
              coef_total <= coef_total + 7'd1;
              if (cabac.coef_last) begin
                state <= E_IDLE;
              end
            end
          end

          default: state <= E_IDLE;
        endcase
      end
    end
  end

  logic unused;
  assign unused = ^cabac.rsp_bins[15:2] ^ (^cabac.rsp_count);

endmodule
