// Back end macroblock pipeline synchronization
interface ntv_sync_if;
  import ntv_pkg::*;

  // Current picture; pic_start pulses before its first pulse of sync
  logic pic_start;
  pic_rec_t pic;

  // One registered copy of the sync pulse per stage, all equal
  logic mvp_pulse;
  logic inter_pulse;
  logic itq_pulse;
  logic intra_pulse;
  logic dbf_pulse;
  logic [BE_STEPS-1:0] step_valid;
  mb_ctrl_t [BE_STEPS-1:0] step_ctrl;

  // Stage finished its macroblock and has room for its output
  logic mvp_ready;
  logic inter_ready;
  logic itq_ready;
  logic intra_ready;
  logic dbf_ready;

  // Picture abandoned: stages drop their work without writes
  logic flush;

  // Raised with flush when the back end gave up on its own (watchdog or a record it cannot parse)
  logic flush_timeout;

  // ntv_refc holds a reference read that ntv_mem has not taken
  logic refc_read_pending;

  // ntv_mvp has a co-located read that ntv_mem has not taken
  logic mvp_read_pending;

  modport ctl(
      output pic_start,
      output pic,
      output mvp_pulse,
      output inter_pulse,
      output itq_pulse,
      output intra_pulse,
      output dbf_pulse,
      output step_valid,
      output step_ctrl,
      output flush,
      output flush_timeout,
      input mvp_ready,
      input inter_ready,
      input itq_ready,
      input intra_ready,
      input dbf_ready,
      input refc_read_pending,
      input mvp_read_pending
  );

  // Stages that run ahead of the pulse (ntv_refc) see no copy of it
  modport stage(
      input pic_start,
      input pic,
      input step_valid,
      input step_ctrl,
      input flush,
      output refc_read_pending
  );

  modport mvp(
      input pic_start,
      input pic,
      input mvp_pulse,
      input step_valid,
      input step_ctrl,
      input flush,
      output mvp_ready,
      output mvp_read_pending
  );

  modport inter(
      input pic_start,
      input pic,
      input inter_pulse,
      input step_valid,
      input step_ctrl,
      input flush,
      output inter_ready
  );

  modport itq(
      input pic_start,
      input pic,
      input itq_pulse,
      input step_valid,
      input step_ctrl,
      input flush,
      output itq_ready
  );

  modport intra(
      input pic_start,
      input pic,
      input intra_pulse,
      input step_valid,
      input step_ctrl,
      input flush,
      output intra_ready
  );

  modport dbf(
      input pic_start,
      input pic,
      input dbf_pulse,
      input step_valid,
      input step_ctrl,
      input flush,
      input flush_timeout,
      output dbf_ready
  );
endinterface
