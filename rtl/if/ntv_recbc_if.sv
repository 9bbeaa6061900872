// Record words broadcast from ntv_bectl to the back end stages
interface ntv_recbc_if;
  import ntv_pkg::*;

  // Slice words go to the slice slot they name. Macroblock words belong to the
  // macroblock that enters step 0 at the next pulse of sync.
  logic valid;
  bc_kind_e kind;
  logic [5:0] index;  // word index within the record
  logic [SLICE_SLOT_W-1:0] slice_slot;
  beat_t data;
  logic last;  // last word of the record

  modport source(output valid, output kind, output index, output slice_slot, output data, output last);
  modport sink(input valid, input kind, input index, input slice_slot, input data, input last);
endinterface
