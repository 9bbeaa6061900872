// Ring records from ntv_dpb for ntv_mbsyn to append
interface ntv_recw_if;
  import ntv_pkg::*;

  // Words of picture, slice, conceal, end and abort records; a slice record
  // hands the following slice data to ntv_mbsyn
  logic valid;
  logic ready;
  ctx_t ctx;
  job_t job;
  beat_t data;
  logic first;
  logic last;

  modport source(output valid, output ctx, output job, output data, output first, output last, input ready);
  modport sink(input valid, input ctx, input job, input data, input first, input last, output ready);
endinterface
