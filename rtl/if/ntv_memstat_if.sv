// Memory port status and control between ntv_mem and ntv_host
interface ntv_memstat_if;
  import ntv_pkg::*;

  // Error responses: one pulse per job with an error since its last report,
  // host errors separately. job_busy of the job and ctx_busy of its context
  // stay high until that report has gone out.
  logic err_valid;
  ctx_t err_ctx;
  job_t err_job;
  logic err_write;
  logic err_host;  // command fetch or completion write

  // Write guard violation, one pulse per dropped write
  logic guard_fault;

  // Outstanding transactions
  logic [NUM_JOBS-1:0] job_busy;
  logic [NUM_CTX-1:0] ctx_busy;
  logic idle;

  // Issue no new address when set
  logic hold;

  modport mem(
      output err_valid,
      output err_ctx,
      output err_job,
      output err_write,
      output err_host,
      output guard_fault,
      output job_busy,
      output ctx_busy,
      output idle,
      input hold
  );

  modport host(
      input err_valid,
      input err_ctx,
      input err_job,
      input err_write,
      input err_host,
      input guard_fault,
      input job_busy,
      input ctx_busy,
      input idle,
      output hold
  );
endinterface
