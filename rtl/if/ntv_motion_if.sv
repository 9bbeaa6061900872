// Macroblock motion from ntv_mvp
interface ntv_motion_if;
  import ntv_pkg::*;

  logic valid;
  logic ready;
  mb_motion_t motion;

  modport source(output valid, output motion, input ready);
  modport sink(input valid, input motion, output ready);
endinterface
