// Memory write client port
interface ntv_mem_wr_if;
  import ntv_pkg::*;

  // Request: two beats of one 64-byte burst; address, context and job held for both
  logic req_valid;
  logic req_ready;
  addr_t req_addr;
  ctx_t req_ctx;
  job_t req_job;
  beat_t req_data;
  strb_t req_strb;
  logic req_last;

  // One response per burst, in request order
  logic rsp_valid;
  logic rsp_err;

  modport client(
      output req_valid,
      output req_addr,
      output req_ctx,
      output req_job,
      output req_data,
      output req_strb,
      output req_last,
      input req_ready,
      input rsp_valid,
      input rsp_err
  );

  modport mem(
      input req_valid,
      input req_addr,
      input req_ctx,
      input req_job,
      input req_data,
      input req_strb,
      input req_last,
      output req_ready,
      output rsp_valid,
      output rsp_err
  );
endinterface
