// Slice headers and job events from ntv_nal to ntv_dpb
interface ntv_fe_evt_if;
  import ntv_pkg::*;

  // Event: job start or end, or a parsed slice header
  logic valid;
  logic ready;
  fe_evt_e kind;
  job_desc_t job;
  slice_ctl_t slice;
  slice_rec_t slice_rec;  // fields ntv_dpb does not fill
  logic bad;  // job or slice ended by an error in ntv_nal

  // Verdict on a good SLICE event, one cycle: accept sends its words and data, reject skips them
  logic verdict_valid;
  logic verdict_accept;

  // Slice record words 1 to 7 (scaling) and 40 to 55 (weights), only after a good SLICE event
  logic word_valid;
  logic word_ready;
  logic [5:0] word_index;
  beat_t word_data;

  // POC type 1 table read, data one cycle after the index; the table holds while a SLICE event is valid
  logic poc_offset_req;
  logic [7:0] poc_offset_index;
  logic signed [31:0] poc_offset;

  modport nal(
      output valid,
      output kind,
      output job,
      output slice,
      output slice_rec,
      output bad,
      input ready,
      input verdict_valid,
      input verdict_accept,
      output word_valid,
      output word_index,
      output word_data,
      input word_ready,
      input poc_offset_req,
      input poc_offset_index,
      output poc_offset
  );

  modport dpb(
      input valid,
      input kind,
      input job,
      input slice,
      input slice_rec,
      input bad,
      output ready,
      output verdict_valid,
      output verdict_accept,
      input word_valid,
      input word_index,
      input word_data,
      output word_ready,
      output poc_offset_req,
      output poc_offset_index,
      input poc_offset
  );
endinterface
