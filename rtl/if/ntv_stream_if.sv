// Jobs and DECODE bytes from ntv_host to ntv_nal
interface ntv_stream_if;
  import ntv_pkg::*;

  // A job beat carries job_desc_t; a DECODE's data beats follow it
  logic valid;
  logic ready;
  logic is_job;
  job_desc_t job;
  beat_t data;
  logic [5:0] bytes;  // valid bytes from byte 0, 1 to 32
  logic last;  // last data beat of the DECODE

  modport source(
      output valid,
      output is_job,
      output job,
      output data,
      output bytes,
      output last,
      input ready
  );

  modport sink(
      input valid,
      input is_job,
      input job,
      input data,
      input bytes,
      input last,
      output ready
  );
endinterface
