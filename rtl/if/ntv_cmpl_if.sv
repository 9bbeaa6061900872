// Completion requests from ntv_dpb to ntv_host
interface ntv_cmpl_if;
  import ntv_pkg::*;

  // PIC entries in output order; done pulses once the entry's write has its response
  logic pic_valid;
  logic pic_ready;
  cpl_entry_t pic;
  logic pic_done;

  // Job finished in the front and back end
  logic job_valid;
  logic job_ready;
  job_t job;
  status_e status;
  logic [31:0] slices;
  logic [31:0] bad_slices;

  modport dpb(
      output pic_valid,
      output pic,
      input pic_ready,
      input pic_done,
      output job_valid,
      output job,
      output status,
      output slices,
      output bad_slices,
      input job_ready
  );

  modport host(
      input pic_valid,
      input pic,
      output pic_ready,
      output pic_done,
      input job_valid,
      input job,
      input status,
      input slices,
      input bad_slices,
      output job_ready
  );
endinterface
