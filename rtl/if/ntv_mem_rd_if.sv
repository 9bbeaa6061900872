// Memory read client port
interface ntv_mem_rd_if;
  import ntv_pkg::*;

  // Request: one 64-byte burst; raise only with room for both beats
  logic req_valid;
  logic req_ready;
  addr_t req_addr;
  ctx_t req_ctx;
  job_t req_job;

  // Response beats in request order, never back-pressured
  logic rsp_valid;
  beat_t rsp_data;
  logic rsp_last;
  logic rsp_err;

  modport client(
      output req_valid,
      output req_addr,
      output req_ctx,
      output req_job,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_last,
      input rsp_err
  );

  modport mem(
      input req_valid,
      input req_addr,
      input req_ctx,
      input req_job,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_last,
      output rsp_err
  );
endinterface
