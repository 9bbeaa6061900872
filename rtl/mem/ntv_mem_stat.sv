// Outstanding counts and error attribution
module ntv_mem_stat
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read path
    input logic rd_accept_valid,
    input ctx_t rd_accept_ctx,
    input job_t rd_accept_job,
    input logic rd_accept_host,
    input logic rd_finish_valid,
    input ctx_t rd_finish_ctx,
    input job_t rd_finish_job,
    input logic rd_finish_host,
    input logic rd_finish_err,

    // Write path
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

    // Requests offered by the clients that count
    input logic [ NUM_CTX-1:0] offer_ctx,
    input logic [NUM_JOBS-1:0] offer_job,

    // Status
    output logic err_valid,
    output ctx_t err_ctx,
    output job_t err_job,
    output logic err_write,
    output logic err_host,
    output logic [NUM_JOBS-1:0] job_busy,
    output logic [NUM_CTX-1:0] ctx_busy,
    output logic idle
);

  localparam int unsigned COUNT_W = $clog2(MAX_READS + MAX_WRITES + 1);

  logic [NUM_JOBS-1:0][COUNT_W-1:0] job_count;
  logic [NUM_CTX-1:0][COUNT_W-1:0] ctx_count;
  logic [COUNT_W-1:0] total_count;
  logic [NUM_JOBS-1:0] pending;
  logic [NUM_CTX-1:0] ctx_reporting;

  // Host transactions count only towards idle
  logic rd_up;
  logic wr_up;
  logic rd_down;
  logic wr_down;
  logic drop_down;

  assign rd_up = rd_accept_valid && !rd_accept_host;
  assign wr_up = wr_accept_valid && !wr_accept_host;
  assign rd_down = rd_finish_valid && !rd_finish_host;
  assign wr_down = wr_finish_valid && !wr_finish_host;
  assign drop_down = wr_drop_valid && !wr_drop_host;

  // Per-job and per-context counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_count   <= '0;
      ctx_count   <= '0;
      total_count <= '0;
    end else begin
      for (int i = 0; i < NUM_JOBS; i++) begin
        job_count[i] <= job_count[i]
            + COUNT_W'(rd_up && rd_accept_job == JOB_W'(i))
            + COUNT_W'(wr_up && wr_accept_job == JOB_W'(i))
            - COUNT_W'(rd_down && rd_finish_job == JOB_W'(i))
            - COUNT_W'(wr_down && wr_finish_job == JOB_W'(i))
            - COUNT_W'(drop_down && wr_drop_job == JOB_W'(i));
      end
      for (int i = 0; i < NUM_CTX; i++) begin
        ctx_count[i] <= ctx_count[i]
            + COUNT_W'(rd_up && rd_accept_ctx == CTX_W'(i))
            + COUNT_W'(wr_up && wr_accept_ctx == CTX_W'(i))
            - COUNT_W'(rd_down && rd_finish_ctx == CTX_W'(i))
            - COUNT_W'(wr_down && wr_finish_ctx == CTX_W'(i))
            - COUNT_W'(drop_down && wr_drop_ctx == CTX_W'(i));
      end
      total_count <= total_count + COUNT_W'(rd_accept_valid) + COUNT_W'(wr_accept_valid) -
          COUNT_W'(rd_finish_valid) - COUNT_W'(wr_finish_valid) - COUNT_W'(wr_drop_valid);
    end
  end

  // The client of a dropped write gets its error response in the cycle after the drop leaves the
  // counts, so the drop keeps its job and context busy, and idle low, for that cycle.
  logic drop_answer;
  logic drop_answer_host;
  ctx_t drop_answer_ctx;
  job_t drop_answer_job;
  logic drop_answer_counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_answer <= 1'b0;
      drop_answer_host <= 1'b0;
    end else begin
      drop_answer <= wr_drop_valid;
      drop_answer_host <= wr_drop_host;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_drop_valid) begin
      drop_answer_ctx <= wr_drop_ctx;
      drop_answer_job <= wr_drop_job;
    end
  end

  assign drop_answer_counted = drop_answer && !drop_answer_host;

  // Register the offers, so that the client request path ends here and the busy path into
  // ntv_host keeps its depth. A request is covered from its second cycle, in which it either
  // still waits or is already counted.
  logic [ NUM_CTX-1:0] offered_ctx;
  logic [NUM_JOBS-1:0] offered_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_ctx <= '0;
      offered_job <= '0;
    end else begin
      offered_ctx <= offer_ctx;
      offered_job <= offer_job;
    end
  end

  // A job stays busy until its error report has gone out, so it cannot retire before the host sees it
  always_comb begin
    for (int i = 0; i < NUM_JOBS; i++) begin
      job_busy[i] = (job_count[i] != '0) || pending[i] || offered_job[i] ||
          (drop_answer_counted && drop_answer_job == JOB_W'(i)) ||
          (err_valid && !err_host && err_job == JOB_W'(i));
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      ctx_busy[i] = (ctx_count[i] != '0) || ctx_reporting[i] || offered_ctx[i] ||
          (drop_answer_counted && drop_answer_ctx == CTX_W'(i));
    end
  end
  assign idle = (total_count == '0) && !drop_answer;

  // Collect errors per job so that no report is lost when several arrive together
  logic [NUM_JOBS-1:0] pending_write;
  ctx_t [NUM_JOBS-1:0] pending_ctx;
  logic host_pending;
  logic host_pending_write;
  logic rd_job_err;
  logic wr_job_err;
  logic [NUM_JOBS-1:0] report;
  logic report_any;
  job_t report_job;

  // A context stays busy until the error reports of its jobs have gone out, so that a fence that
  // waits for ctx_busy also takes the reports of the transactions it waited for.
  always_comb begin
    ctx_reporting = '0;
    for (int i = 0; i < NUM_JOBS; i++) begin
      if (pending[i]) begin
        ctx_reporting[pending_ctx[i]] = 1'b1;
      end
    end
    if (err_valid && !err_host) begin
      ctx_reporting[err_ctx] = 1'b1;
    end
  end

  assign rd_job_err = rd_finish_valid && rd_finish_err && !rd_finish_host;
  assign wr_job_err = wr_finish_valid && wr_finish_err && !wr_finish_host;

  // Report the host first, then the lowest job
  always_comb begin
    report = '0;
    report_job = '0;
    report_any = 1'b0;
    if (!host_pending) begin
      for (int i = NUM_JOBS - 1; i >= 0; i--) begin
        if (pending[i]) begin
          report_job = JOB_W'(i);
          report_any = 1'b1;
        end
      end
      if (report_any) begin
        report[report_job] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      pending_write <= '0;
      host_pending <= 1'b0;
      host_pending_write <= 1'b0;
      err_valid <= 1'b0;
      err_host <= 1'b0;
      err_write <= 1'b0;
      err_job <= '0;
      err_ctx <= '0;
    end else begin

      // Emit one report
      err_valid <= host_pending || report_any;
      err_host  <= host_pending;
      err_write <= host_pending ? host_pending_write : pending_write[report_job];
      err_job   <= report_job;
      err_ctx   <= pending_ctx[report_job];
      pending   <= pending & ~report;
      if (host_pending) begin
        host_pending <= 1'b0;
      end

      // Collect new errors
      if (rd_job_err) begin
        pending[rd_finish_job] <= 1'b1;
        pending_write[rd_finish_job] <= 1'b0;
        pending_ctx[rd_finish_job] <= rd_finish_ctx;
      end
      if (wr_job_err) begin
        pending[wr_finish_job] <= 1'b1;
        pending_write[wr_finish_job] <= 1'b1;
        pending_ctx[wr_finish_job] <= wr_finish_ctx;
      end
      if (rd_finish_valid && rd_finish_err && rd_finish_host) begin
        host_pending <= 1'b1;
        host_pending_write <= 1'b0;
      end
      if (wr_finish_valid && wr_finish_err && wr_finish_host) begin
        host_pending <= 1'b1;
        host_pending_write <= 1'b1;
      end
    end
  end

endmodule
