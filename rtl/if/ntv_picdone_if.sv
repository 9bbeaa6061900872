// Picture reconstructed, every write acknowledged
interface ntv_picdone_if;
  import ntv_pkg::*;

  logic valid;
  pic_done_t info;

  modport source(output valid, output info);
  modport listener(input valid, input info);
endinterface
