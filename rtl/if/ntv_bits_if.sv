// Slice data RBSP words, most significant bit first
interface ntv_bits_if;
  import ntv_pkg::*;

  logic valid;
  logic ready;
  logic [31:0] data;
  logic [5:0] count;  // valid bits from bit 31, 1 to 32
  logic first;  // first word of a slice's data
  logic [2:0] phase;  // with first: bit position of bit 31 within its byte
  logic last;  // last word before the stop bit

  modport source(
      output valid,
      output data,
      output count,
      output first,
      output phase,
      output last,
      input ready
  );

  modport sink(
      input valid,
      input data,
      input count,
      input first,
      input phase,
      input last,
      output ready
  );
endinterface
