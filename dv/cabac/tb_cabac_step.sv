// Two-bin step properties in simulation
module tb_cabac_step;
  import ntv_cabac_pkg::*;

  localparam int unsigned STEPS = 200000;

  logic clk;
  range_t range;
  range_t offset;
  logic [15:0] bits;
  ctx_state_t ctx0;
  ctx_state_t ctx1_if0;
  ctx_state_t ctx1_if1;
  logic two_if0;
  logic two_if1;
  logic fuse;

  ntv_cabac_step_formal u_formal (
      .clk(clk),
      .range(range),
      .offset(offset),
      .bits(bits),
      .ctx0(ctx0),
      .ctx1_if0(ctx1_if0),
      .ctx1_if1(ctx1_if1),
      .two_if0(two_if0),
      .two_if1(two_if1),
      .fuse(fuse)
  );

  // Draw a legal context state
  function automatic ctx_state_t random_ctx();
    ctx_state_t ctx;
    ctx.state = state_t'($urandom_range(62, 0));
    ctx.mps   = 1'($urandom);
    return ctx;
  endfunction

  // Drive a new legal engine state on every falling edge
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk = 1'b0;
    for (int step = 0; step < STEPS; step++) begin
      // Stress the edges of the legal range now and then
      range = range_t'($urandom_range(510, 256));
      if ($urandom_range(7, 0) == 0) range = 9'd256;
      offset = range_t'($urandom_range(int'(range) - 1, 0));
      if ($urandom_range(7, 0) == 0) offset = range - 9'd1;
      bits = 16'($urandom);
      ctx0 = random_ctx();
      ctx1_if0 = random_ctx();
      ctx1_if1 = random_ctx();
      two_if0 = 1'($urandom);
      two_if1 = 1'($urandom);
      fuse = 1'($urandom);
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      if (step % 50000 == 0) $display("tb_cabac_step: %0d steps", step);
    end
    $display("tb_cabac_step: PASS %0d steps", STEPS);
    $finish;
  end

endmodule
