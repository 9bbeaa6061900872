// CABAC engine unit testbench
module tb_cabac;
  import ntv_pkg::*;

  import "DPI-C" function int cabac_tb_build(
    input int kind,
    input int seed
  );
  import "DPI-C" function int cabac_tb_bit_count();
  import "DPI-C" function int cabac_tb_window(input int pos);
  import "DPI-C" function int cabac_tb_txn(
    input int index,
    input int field
  );
  import "DPI-C" function int cabac_tb_coef(
    input int index,
    input int coef,
    input int field
  );
  import "DPI-C" function int cabac_tb_residual_bins();
  import "DPI-C" function int cabac_tb_block_bins();

  localparam int TXN_DECISION = 0;
  localparam int TXN_BYPASS = 1;
  localparam int TXN_TERMINATE = 2;
  localparam int TXN_UEG = 3;
  localparam int TXN_RESIDUAL = 4;
  localparam int TXN_INIT = 8;
  localparam int TXN_MB_START = 9;
  localparam int TXN_PCM = 10;
  localparam int TXN_EXPECT_ERR = 11;
  localparam int TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  ntv_cabac_if cabac ();

  ntv_cabac dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cabac(cabac)
  );

  // Testbench state
  int kind;
  int seed;
  int pos;
  int seg_end;
  int errors;
  int cycles;
  bit stalls;
  bit debug;
  bit err_seen;
  bit rsp_seen;
  int rsp_bins;
  int rsp_count;
  int rsp_value;
  bit accepted;
  bit init_accepted;
  int exp_index[$];
  int exp_level[$];
  bit exp_last[$];
  bit truncated;
  longint residual_cycles;
  bit residual_busy;
  bit cbf_busy;
  int err_index;
  longint block_cycles;
  bit hold_coef;
  bit aborted;

  // Bit reader model: pos advances by the bits the engine reports used, lend_pos by the words lent
  int lend_pos;
  bit offer_valid;
  logic [31:0] offer_data;
  int offer_count;
  bit offer_end;
  bit end_sent;

  // One clock from a falling edge: drive the word channel, settle, sample what the
  // rising edge will take, then wait for the next falling edge
  task automatic step();
    cabac.bits_valid = offer_valid;
    cabac.bits_data  = offer_data;
    cabac.bits_count = 6'(offer_count);
    cabac.bits_end   = offer_end;
    cabac.coef_ready = hold_coef ? 1'b0 : (stalls ? ($urandom_range(0, 3) != 0) : 1'b1);
    #1;
    cycles++;
    if (debug) begin
      $display(
          "  cycle %0d pos %0d lend %0d offer %0d/%0d ready %0d used %0d release %0d phase %0d range %0d offset %0d rsp %0d bins %h",
          cycles, pos, lend_pos, offer_valid, offer_count, cabac.bits_ready, cabac.bits_used,
          cabac.bits_release, dut.u_core.ctrl_q.phase, dut.u_core.range_q, dut.u_core.offset_q,
          cabac.rsp_valid, cabac.rsp_bins);
      $display(
          "    pos %0d armed %0d ctx %0d %0d %0d two %0d%0d st %0d/%0d b0 %0d b1 %0d two %0d byp %0d/%0d",
          dut.u_core.ctrl_q.pos, dut.u_core.armed_q, dut.u_core.step_q.desc.ctx0,
          dut.u_core.step_q.desc.ctx1_if0, dut.u_core.step_q.desc.ctx1_if1,
          dut.u_core.step_q.desc.two_if0, dut.u_core.step_q.desc.two_if1,
          dut.u_core.step_q.opt0.state, dut.u_core.step_q.opt0.prob.mps, dut.u_core.step_bin0,
          dut.u_core.step_bin1, dut.u_core.step_two, dut.u_core.step_byp, dut.u_core.step_byp_bin);
    end
    accepted = cabac.req_valid && cabac.req_ready;
    init_accepted = cabac.init_valid && cabac.init_ready;
    pos += int'(cabac.bits_used);

    // Lend the next word once the engine shows room, with random gaps; a release returns every
    // bit not yet used
    if (cabac.bits_release) begin
      lend_pos = pos;
      offer_valid = 1'b0;
      end_sent = 1'b0;
    end else begin
      if (offer_valid && cabac.bits_ready) offer_valid = 1'b0;
      if (!offer_valid && cabac.bits_ready && !end_sent && !(stalls && ($urandom_range(
              0, 3
          ) == 0))) begin
        int left;
        left = seg_end - lend_pos;
        if (left < 0) left = 0;
        offer_count = (left > 32) ? 32 : left;
        offer_end   = (left <= 32);
        offer_data  = cabac_tb_window(lend_pos);
        if (offer_count < 32) offer_data = offer_data & ~(32'hFFFF_FFFF >> offer_count);
        lend_pos += offer_count;
        end_sent = offer_end;
        offer_valid = 1'b1;
      end
    end
    if (cabac.err) err_seen = 1'b1;
    if (cabac.rsp_valid) begin
      rsp_seen  = 1'b1;
      rsp_bins  = int'(cabac.rsp_bins);
      rsp_count = int'(cabac.rsp_count);
      rsp_value = int'(cabac.rsp_value);
    end
    if (residual_busy || cbf_busy) residual_cycles++;
    if (residual_busy) block_cycles++;

    // Compare each coefficient in coding order
    if (cabac.coef_valid && cabac.coef_ready) begin
      shortint level;
      level = cabac.coef_level;
      if (exp_index.size() == 0) begin
        $display("  error: unexpected coefficient %0d %0d", cabac.coef_index, level);
        errors++;
      end else begin
        if (!truncated_past() && (int'(cabac.coef_index) != exp_index[0] ||
                                  int'(level) != exp_level[0] ||
                                  cabac.coef_last != exp_last[0])) begin
          $display("  error: coefficient %0d %0d last %0d, expected %0d %0d last %0d",
                   cabac.coef_index, level, cabac.coef_last, exp_index[0], exp_level[0],
                   exp_last[0]);
          errors++;
        end
        void'(exp_index.pop_front());
        void'(exp_level.pop_front());
        void'(exp_last.pop_front());
        if (exp_index.size() == 0) residual_busy = 1'b0;
      end
    end
    @(negedge clk);
  endtask

  // Results after the engine has read every bit of a cut slice are not checked
  function automatic bit truncated_past();
    return truncated && (pos >= seg_end);
  endfunction

  // Drive a request until the engine takes it
  task automatic send(output bit ok);
    int waited;
    cabac.req_valid = 1'b1;
    waited = 0;
    ok = 1'b0;
    do begin
      step();
      waited++;
    end while (!accepted && !err_seen && waited < TIMEOUT);
    cabac.req_valid = 1'b0;
    ok = accepted;
    if (!accepted && !err_seen) begin
      $display("  error: request not taken");
      errors++;
    end
  endtask

  // Wait for the response of a request
  task automatic wait_rsp(output bit ok);
    int waited;
    waited = 0;
    while (!rsp_seen && !err_seen && waited < TIMEOUT) begin
      step();
      waited++;
    end
    ok = rsp_seen;
    if (!rsp_seen && !err_seen) begin
      $display("  error: no response");
      errors++;
    end
  endtask

  task automatic check(string what, int got, int expected);
    if (got != expected && !truncated_past()) begin
      $display("  error: %s %0d, expected %0d", what, got, expected);
      errors++;
    end
  endtask

  // Abort a residual request that stalls on a full coefficient queue, then check that the engine
  // takes no bits, gives nothing more and accepts the next init
  task automatic abort_residual();
    int taken;
    hold_coef = 1'b1;
    repeat ($urandom_range(4, 40)) step();
    $display("  abort in phase %0d with %0d coefficients queued", dut.u_core.ctrl_q.phase,
             dut.u_core.coef_fill);
    cabac.cancel = 1'b1;
    step();
    cabac.cancel = 1'b0;
    hold_coef = 1'b0;
    exp_index.delete();
    exp_level.delete();
    exp_last.delete();
    residual_busy = 1'b0;
    taken = pos;
    for (int waited = 0; waited < 50; waited++) begin
      rsp_seen = 1'b0;
      step();
      if (rsp_seen || (cabac.coef_valid && cabac.coef_ready) || pos != taken) begin
        $display("  error: the engine went on after the abort");
        errors++;
        break;
      end
    end
    if (err_seen) begin
      $display("  error: engine error after the abort");
      errors++;
    end
    aborted = 1'b1;
  endtask

  // Run one built case
  task automatic run_case(int txns, int reset_at, output bit expect_err);
    bit ok;
    int abort_from;
    int arg[8];
    int kind_of;
    abort_from = txns / 3;
    expect_err = 1'b0;
    for (int index = 0; index < txns; index++) begin
      if (cabac_tb_txn(index, -1) == TXN_EXPECT_ERR) expect_err = 1'b1;
    end
    for (int index = 0; index < txns && errors == 0 && !err_seen; index++) begin
      kind_of   = cabac_tb_txn(index, -1);
      err_index = index;
      for (int field = 0; field < 8; field++) arg[field] = cabac_tb_txn(index, field);
      if (index % 200 == 0) $display("  request %0d of %0d", index, txns);

      // Reset in mid-traffic with a request waiting, then give up the case
      if (index == reset_at) begin
        repeat ($urandom_range(0, 3)) step();
        $display("  reset at request %0d", index);
        rst_n = 1'b0;
        cabac.req_op = CABAC_BYPASS;
        cabac.req_count = 5'd4;
        cabac.req_valid = 1'b1;
        cabac.init_valid = 1'b1;
        repeat (3) begin
          step();
          if (accepted || init_accepted) begin
            $display("  error: transfer accepted in reset");
            errors++;
          end
        end
        cabac.req_valid = 1'b0;
        cabac.init_valid = 1'b0;
        rst_n = 1'b1;
        exp_index.delete();
        exp_level.delete();
        exp_last.delete();
        residual_busy = 1'b0;
        err_seen = 1'b0;
        return;
      end
      rsp_seen = 1'b0;
      case (kind_of)
        TXN_INIT: begin
          pos = arg[4];
          seg_end = arg[7];
          lend_pos = pos;
          offer_valid = 1'b0;
          end_sent = 1'b0;
          cabac.init_valid = 1'b1;
          cabac.init_slice_type = slice_type_e'(arg[0]);
          cabac.init_idc = 2'(arg[1]);
          cabac.init_qp = qp_t'(arg[2]);
          cabac.init_engine_only = arg[3][0];
          do step(); while (!init_accepted);
          cabac.init_valid = 1'b0;
        end
        TXN_MB_START: begin
          cabac.mb_start = 1'b1;
          step();
          cabac.mb_start = 1'b0;
        end
        TXN_DECISION: begin
          cabac.req_op = CABAC_DECISION;
          cabac.req_ctx0 = cabac_ctx_t'(arg[0]);
          cabac.req_ctx1_if0 = cabac_ctx_t'(arg[1]);
          cabac.req_ctx1_if1 = cabac_ctx_t'(arg[2]);
          cabac.req_two_if0 = arg[3][0];
          cabac.req_two_if1 = arg[4][0];
          cbf_busy = arg[7][0];
          send(ok);
          if (ok) wait_rsp(ok);
          cbf_busy = 1'b0;
          if (ok) begin
            check("decision bins", rsp_bins & 3, arg[5]);
            check("decision count", rsp_count, arg[6]);
          end
        end
        TXN_BYPASS: begin
          cabac.req_op = CABAC_BYPASS;
          cabac.req_count = 5'(arg[0]);
          send(ok);
          if (ok) wait_rsp(ok);
          if (ok) begin
            check("bypass bins", rsp_bins & ((1 << arg[0]) - 1), arg[5]);
            check("bypass count", rsp_count, arg[0]);
          end
        end
        TXN_UEG: begin
          cabac.req_op = CABAC_UEG_SUFFIX;
          cabac.req_count = 5'(arg[0]);
          send(ok);
          if (ok) wait_rsp(ok);
          if (ok) check("suffix value", rsp_value, arg[5]);
        end
        TXN_TERMINATE: begin
          cabac.req_op = CABAC_TERMINATE;
          send(ok);
          if (ok) wait_rsp(ok);
          if (ok) begin
            check("terminate bin", rsp_bins & 1, arg[5]);
            if (arg[5] != 0 && arg[6] != 0) check("slice end position", pos, arg[6]);
          end
        end
        TXN_PCM: begin
          check("PCM position", pos, arg[0]);
          pos = arg[1];
        end
        TXN_RESIDUAL: begin
          cabac.req_op = CABAC_RESIDUAL;
          cabac.req_block_cat = 4'(arg[0]);
          cabac.req_max_coef = 7'(arg[1]);
          cabac.req_field = arg[2][0];
          cabac.req_two_if1 = arg[5][0];
          cabac.req_ctx0 = cabac_ctx_t'(arg[6]);
          for (int coef = 0; coef < arg[3]; coef++) begin
            exp_index.push_back(cabac_tb_coef(index, coef, 0));
            exp_level.push_back(cabac_tb_coef(index, coef, 1));
            exp_last.push_back(coef == arg[3] - 1);
          end
          residual_busy = (arg[3] != 0);
          cbf_busy = arg[5][0];
          send(ok);

          // A request that starts with coded_block_flag answers it
          if (ok && arg[5][0]) begin
            wait_rsp(ok);
            if (ok) check("coded_block_flag", rsp_bins & 1, arg[7]);
          end
          cbf_busy = 1'b0;
          if (ok && reset_at == -2 && index >= abort_from && arg[3] >= 6) begin
            abort_residual();
            return;
          end
        end
        TXN_EXPECT_ERR: begin
          for (int waited = 0; !err_seen && waited < 1000; waited++) step();
        end
        default: begin
        end
      endcase
    end

    // A ceiling error comes in the request that crosses it, or for a RESIDUAL request
    // possibly while the next request waits
    for (int index = 0; index < txns; index++) begin
      if (cabac_tb_txn(
              index, -1
          ) == TXN_EXPECT_ERR && cabac_tb_txn(
              index, 1
          ) != 0 && err_seen && (err_index < cabac_tb_txn(
              index, 0
          ) || err_index > cabac_tb_txn(
              index, 0
          ) + (cabac_tb_txn(
              index, 1
          ) == 2 ? 0 : 1))) begin
        $display("  error: engine error at request %0d, expected at %0d", err_index, cabac_tb_txn(
                 index, 0));
        errors++;
      end
    end

    // Drain the coefficient queue
    for (int waited = 0; exp_index.size() != 0 && !err_seen && waited < TIMEOUT; waited++) begin
      step();
    end
    if (exp_index.size() != 0 && !err_seen) begin
      $display("  error: %0d coefficients missing", exp_index.size());
      errors++;
    end
  endtask

  initial begin
    int txns;
    bit expect_err;
    if (!$value$plusargs("kind=%d", kind)) kind = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    stalls = (kind != 1) && (kind != 10) && !$test$plusargs("nostall");
    truncated = (kind == 2);
    errors = 0;
    err_seen = 1'b0;
    residual_cycles = 0;
    residual_busy = 1'b0;
    cbf_busy = 1'b0;
    block_cycles = 0;
    cabac.init_valid = 1'b0;
    cabac.req_valid = 1'b0;
    cabac.mb_start = 1'b0;
    cabac.cancel = 1'b0;
    hold_coef = 1'b0;
    aborted = 1'b0;
    cabac.coef_ready = 1'b0;
    offer_valid = 1'b0;
    offer_data = '0;
    offer_count = 0;
    offer_end = 1'b0;
    end_sent = 1'b0;
    lend_pos = 0;
    cabac.bits_valid = 1'b0;
    cabac.bits_data = '0;
    cabac.bits_count = '0;
    cabac.bits_end = 1'b0;
    cabac.init_slice_type = SLICE_I;
    cabac.init_idc = '0;
    cabac.init_qp = '0;
    cabac.init_engine_only = 1'b0;
    cabac.req_op = CABAC_DECISION;
    cabac.req_ctx0 = '0;
    cabac.req_ctx1_if0 = '0;
    cabac.req_ctx1_if1 = '0;
    cabac.req_two_if0 = 1'b0;
    cabac.req_two_if1 = 1'b0;
    cabac.req_count = '0;
    cabac.req_block_cat = '0;
    cabac.req_max_coef = '0;
    cabac.req_field = 1'b0;
    pos = 0;
    seg_end = 0;

    $display("tb_cabac: building case kind %0d seed %0d", kind, seed);
    txns = cabac_tb_build((kind == 9) ? 0 : kind, seed);
    if (txns < 0) begin
      $display("tb_cabac: FAIL kind %0d seed %0d: case did not build", kind, seed);
      $finish;
    end
    $display("tb_cabac: %0d requests, %0d bits", txns, cabac_tb_bit_count());

    // Reset, then start in the first cycle after it
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cycles = 0;
    if (kind == 4) begin
      run_case(txns, txns / 2, expect_err);
      $display("tb_cabac: restarting after reset");
    end
    if (kind == 9) begin
      run_case(txns, -2, expect_err);
      if (!aborted) begin
        $display("  error: no residual request to abort");
        errors++;
      end
      $display("tb_cabac: restarting after the abort");
    end
    run_case(txns, -1, expect_err);

    if (expect_err && !err_seen) begin
      $display("  error: engine did not flag the error");
      errors++;
    end
    if (!expect_err && err_seen) begin
      $display("  error: unexpected engine error");
      errors++;
    end
    if (kind == 1 || kind == 10) begin
      $display(
          "tb_cabac: residual bins with coded_block_flag %0d in %0d cycles, %0.3f bins per cycle",
          cabac_tb_residual_bins(), residual_cycles,
          real'(cabac_tb_residual_bins()) / real'(residual_cycles));
      $display("tb_cabac: RESIDUAL requests alone %0d bins in %0d cycles, %0.3f bins per cycle",
               cabac_tb_block_bins(), block_cycles,
               real'(cabac_tb_block_bins()) / real'(block_cycles));
      $display("tb_cabac: all bins in %0d cycles", cycles);
    end
    if (errors == 0) $display("tb_cabac: PASS kind %0d seed %0d", kind, seed);
    else $display("tb_cabac: FAIL kind %0d seed %0d (%0d errors)", kind, seed, errors);
    $finish;
  end

endmodule
