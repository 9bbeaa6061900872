// Back end macroblock pipeline synchronization
interface ntv_sync_if;
  import ntv_pkg::*;

  // Current picture; pic_start pulses before its first pulse of sync
  logic pic_start;
  pic_rec_t pic;

  // Every stage moves to its next macroblock on the pulse
  logic pulse;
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

  modport ctl(
      output pic_start,
      output pic,
      output pulse,
      output step_valid,
      output step_ctrl,
      output flush,
      input mvp_ready,
      input inter_ready,
      input itq_ready,
      input intra_ready,
      input dbf_ready
  );

  modport stage(input pic_start, input pic, input pulse, input step_valid, input step_ctrl, input flush);

  modport mvp(input pic_start, input pic, input pulse, input step_valid, input step_ctrl, input flush, output mvp_ready);
  modport inter(input pic_start, input pic, input pulse, input step_valid, input step_ctrl, input flush, output inter_ready);
  modport itq(input pic_start, input pic, input pulse, input step_valid, input step_ctrl, input flush, output itq_ready);
  modport intra(input pic_start, input pic, input pulse, input step_valid, input step_ctrl, input flush, output intra_ready);
  modport dbf(input pic_start, input pic, input pulse, input step_valid, input step_ctrl, input flush, output dbf_ready);
endinterface
