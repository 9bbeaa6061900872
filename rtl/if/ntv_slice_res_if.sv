// Slice outcome from ntv_mbsyn to ntv_dpb
interface ntv_slice_res_if;
  import ntv_pkg::*;

  logic valid;
  logic ready;
  slice_result_t result;

  modport mbsyn(output valid, output result, input ready);
  modport dpb(input valid, input result, output ready);
endinterface
