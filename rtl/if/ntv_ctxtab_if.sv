// Context table and completion ring as seen by every unit
interface ntv_ctxtab_if;
  import ntv_pkg::*;

  ctx_entry_t [NUM_CTX-1:0] entry;
  addr_t cpl_base;
  logic [31:0] cpl_bytes;

  modport host(output entry, output cpl_base, output cpl_bytes);
  modport user(input entry, input cpl_base, input cpl_bytes);
endinterface
