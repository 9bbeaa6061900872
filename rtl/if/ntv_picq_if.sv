// Picture queue from the front end to the back end
interface ntv_picq_if;
  import ntv_pkg::*;

  logic valid;
  logic ready;
  picq_entry_t entry;

  modport source(output valid, output entry, input ready);
  modport sink(input valid, input entry, output ready);
endinterface
