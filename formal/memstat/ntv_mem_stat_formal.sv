// Error reports and busy flags of ntv_mem_stat
module ntv_mem_stat_formal
  import ntv_pkg::*;
#(
    parameter  bit          ASSUME_RULES = 1'b1,
    localparam int unsigned RD_HELD_W    = $clog2(MAX_READS + 1),
    localparam int unsigned WR_HELD_W    = $clog2(MAX_WRITES + 1)
) (
    input logic clk,

    // Free inputs, new in every cycle
    input logic rst_n,
    input logic rd_accept_valid,
    input ctx_t rd_accept_ctx,
    input job_t rd_accept_job,
    input logic rd_accept_host,
    input logic rd_finish_valid,
    input ctx_t rd_finish_ctx,
    input job_t rd_finish_job,
    input logic rd_finish_host,
    input logic rd_finish_err,
    input logic wr_accept_valid,
    input ctx_t wr_accept_ctx,
    input job_t wr_accept_job,
    input logic wr_accept_host,
    input logic wr_finish_valid,
    input ctx_t wr_finish_ctx,
    input job_t wr_finish_job,
    input logic wr_finish_host,
    input logic wr_finish_err,
    input logic wr_drop_valid,
    input ctx_t wr_drop_ctx,
    input job_t wr_drop_job,
    input logic wr_drop_host,
    input logic [NUM_CTX-1:0] offer_ctx,
    input logic [NUM_JOBS-1:0] offer_job
);

  logic err_valid;
  ctx_t err_ctx;
  job_t err_job;
  logic err_write;
  logic err_host;
  logic [NUM_JOBS-1:0] job_busy;
  logic [NUM_CTX-1:0] ctx_busy;
  logic idle;

  ntv_mem_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .rd_accept_valid(rd_accept_valid),
      .rd_accept_ctx(rd_accept_ctx),
      .rd_accept_job(rd_accept_job),
      .rd_accept_host(rd_accept_host),
      .rd_finish_valid(rd_finish_valid),
      .rd_finish_ctx(rd_finish_ctx),
      .rd_finish_job(rd_finish_job),
      .rd_finish_host(rd_finish_host),
      .rd_finish_err(rd_finish_err),
      .wr_accept_valid(wr_accept_valid),
      .wr_accept_ctx(wr_accept_ctx),
      .wr_accept_job(wr_accept_job),
      .wr_accept_host(wr_accept_host),
      .wr_finish_valid(wr_finish_valid),
      .wr_finish_ctx(wr_finish_ctx),
      .wr_finish_job(wr_finish_job),
      .wr_finish_host(wr_finish_host),
      .wr_finish_err(wr_finish_err),
      .wr_drop_valid(wr_drop_valid),
      .wr_drop_ctx(wr_drop_ctx),
      .wr_drop_job(wr_drop_job),
      .wr_drop_host(wr_drop_host),
      .offer_ctx(offer_ctx),
      .offer_job(offer_job),
      .err_valid(err_valid),
      .err_ctx(err_ctx),
      .err_job(err_job),
      .err_write(err_write),
      .err_host(err_host),
      .job_busy(job_busy),
      .ctx_busy(ctx_busy),
      .idle(idle)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Classify this cycle's transaction events per job
  logic [NUM_JOBS-1:0] rd_up;
  logic [NUM_JOBS-1:0] wr_up;
  logic [NUM_JOBS-1:0] rd_down;
  logic [NUM_JOBS-1:0] wr_down;
  logic [NUM_JOBS-1:0] drop_down;
  logic [NUM_JOBS-1:0] job_error;
  logic [NUM_JOBS-1:0] job_report;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      rd_up[j] = rd_accept_valid && !rd_accept_host && (rd_accept_job == JOB_W'(j));
      wr_up[j] = wr_accept_valid && !wr_accept_host && (wr_accept_job == JOB_W'(j));
      rd_down[j] = rd_finish_valid && !rd_finish_host && (rd_finish_job == JOB_W'(j));
      wr_down[j] = wr_finish_valid && !wr_finish_host && (wr_finish_job == JOB_W'(j));
      drop_down[j] = wr_drop_valid && !wr_drop_host && (wr_drop_job == JOB_W'(j));
      job_error[j] = (rd_down[j] && rd_finish_err) || (wr_down[j] && wr_finish_err);
      job_report[j] = err_valid && !err_host && (err_job == JOB_W'(j));
    end
  end

  // Count outstanding transactions per path, per job and for the host
  logic [RD_HELD_W-1:0] rd_total;
  logic [WR_HELD_W-1:0] wr_total;
  logic [RD_HELD_W-1:0] rd_host_held;
  logic [WR_HELD_W-1:0] wr_host_held;
  logic [NUM_JOBS-1:0][RD_HELD_W-1:0] rd_held;
  logic [NUM_JOBS-1:0][WR_HELD_W-1:0] wr_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_total <= '0;
      wr_total <= '0;
      rd_host_held <= '0;
      wr_host_held <= '0;
      rd_held <= '0;
      wr_held <= '0;
    end else begin
      rd_total <= rd_total + RD_HELD_W'(rd_accept_valid) - RD_HELD_W'(rd_finish_valid);
      wr_total <= wr_total + WR_HELD_W'(wr_accept_valid) - WR_HELD_W'(wr_finish_valid) -
          WR_HELD_W'(wr_drop_valid);
      rd_host_held <= rd_host_held + RD_HELD_W'(rd_accept_valid && rd_accept_host) -
          RD_HELD_W'(rd_finish_valid && rd_finish_host);
      wr_host_held <= wr_host_held + WR_HELD_W'(wr_accept_valid && wr_accept_host) -
          WR_HELD_W'(wr_finish_valid && wr_finish_host) - WR_HELD_W'(wr_drop_valid && wr_drop_host);
      for (int j = 0; j < NUM_JOBS; j++) begin
        rd_held[j] <= rd_held[j] + RD_HELD_W'(rd_up[j]) - RD_HELD_W'(rd_down[j]);
        wr_held[j] <= wr_held[j] + WR_HELD_W'(wr_up[j]) - WR_HELD_W'(wr_down[j]) -
            WR_HELD_W'(drop_down[j]);
      end
    end
  end

  // Track the error reports each job still owes, from the response to the cycle after its report
  logic [NUM_JOBS-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= (owed & ~job_report) | job_error;
    end
  end

  // Bind each job to one context while it has work or a report in flight
  logic [NUM_JOBS-1:0] job_live;
  ctx_t [NUM_JOBS-1:0] job_ctx;

  always_comb begin
    for (int j = 0; j < NUM_JOBS; j++) begin
      job_live[j] = (rd_held[j] != '0) || (wr_held[j] != '0) || owed[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ctx <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (rd_up[j]) begin
          job_ctx[j] <= rd_accept_ctx;
        end
        if (wr_up[j]) begin
          job_ctx[j] <= wr_accept_ctx;
        end
      end
    end
  end

  // Keep the rules of ntv_mem_rd, ntv_mem_wr and ntv_host_retire. The proof runs without them, so
  // that no rule can hide a fault, and the cover run keeps them, so that its traces are real ones.
  always_comb begin
    if (ASSUME_RULES && rst_n && !first_cycle) begin

      // Accept only below the outstanding limits
      if (rd_accept_valid) begin
        assume (rd_total < RD_HELD_W'(MAX_READS));
      end
      if (wr_accept_valid) begin
        assume (wr_total < WR_HELD_W'(MAX_WRITES));
      end

      // Finish or drop only what is outstanding, with the host flag, job and context it took
      if (rd_finish_valid && rd_finish_host) begin
        assume (rd_host_held != '0);
      end
      if (rd_finish_valid && !rd_finish_host) begin
        assume (rd_held[rd_finish_job] != '0);
        assume (rd_finish_ctx == job_ctx[rd_finish_job]);
      end
      assume ({1'b0, wr_host_held} >= (WR_HELD_W + 1)'(wr_finish_valid && wr_finish_host) +
          (WR_HELD_W + 1)'(wr_drop_valid && wr_drop_host));
      for (int j = 0; j < NUM_JOBS; j++) begin
        assume ({1'b0, wr_held[j]} >= (WR_HELD_W + 1)'(wr_down[j]) +
            (WR_HELD_W + 1)'(drop_down[j]));
      end
      if (wr_finish_valid && !wr_finish_host) begin
        assume (wr_finish_ctx == job_ctx[wr_finish_job]);
      end
      if (wr_drop_valid && !wr_drop_host) begin
        assume (wr_drop_ctx == job_ctx[wr_drop_job]);
      end

      // Keep a job on one context until it has retired
      if (rd_accept_valid && !rd_accept_host && job_live[rd_accept_job]) begin
        assume (rd_accept_ctx == job_ctx[rd_accept_job]);
      end
      if (wr_accept_valid && !wr_accept_host && job_live[wr_accept_job]) begin
        assume (wr_accept_ctx == job_ctx[wr_accept_job]);
      end
      if (rd_accept_valid && !rd_accept_host && wr_accept_valid && !wr_accept_host &&
          (rd_accept_job == wr_accept_job)) begin
        assume (rd_accept_ctx == wr_accept_ctx);
      end
    end
  end

  // Remember last cycle's busy flags, offers and the contexts that had nothing outstanding
  logic [NUM_CTX-1:0] ctx_quiet;
  logic [NUM_CTX-1:0] ctx_busy_last;
  logic [NUM_CTX-1:0] ctx_quiet_last;

  always_comb begin
    ctx_quiet = '1;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if ((rd_held[j] != '0) || (wr_held[j] != '0)) begin
        ctx_quiet[job_ctx[j]] = 1'b0;
      end
    end
  end

  logic [ NUM_CTX-1:0] offer_ctx_last;
  logic [NUM_JOBS-1:0] offer_job_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_busy_last  <= '0;
      ctx_quiet_last <= '0;
      offer_ctx_last <= '0;
      offer_job_last <= '0;
    end else begin
      ctx_busy_last  <= ctx_busy;
      ctx_quiet_last <= ctx_quiet;
      offer_ctx_last <= offer_ctx;
      offer_job_last <= offer_job;
    end
  end

  always_comb begin
    if (!first_cycle) begin

      // Report a context only after a cycle in which it was busy
      if (err_valid && !err_host) begin
        assert (ctx_busy_last[err_ctx]);
      end

      // Keep a job busy while it owes an error report and while the report is sent
      assert ((owed & ~job_busy) == '0);
      assert ((job_report & ~job_busy) == '0);

      // Keep a context and a job busy in the cycle after a request of theirs is offered
      assert ((offer_ctx_last & ~ctx_busy) == '0);
      assert ((offer_job_last & ~job_busy) == '0);
    end
  end

  // Reach a report of a read error and of a write error after the context has drained
  logic [NUM_CTX-1:0] ctx_drained;

  assign ctx_drained = ctx_quiet & ctx_quiet_last;

  always_comb begin
    if (!first_cycle) begin
      cover (rst_n && err_valid && !err_host && !err_write && ctx_drained[err_ctx]);
      cover (rst_n && err_valid && !err_host && err_write && ctx_drained[err_ctx]);
    end
  end

  // Unused outputs
  logic unused;
  assign unused = idle;

endmodule
