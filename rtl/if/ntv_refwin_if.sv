// Reference windows from ntv_refc to ntv_inter, in window order
interface ntv_refwin_if;
  import ntv_pkg::*;

  localparam int unsigned WIN_ROWS = 9;
  localparam int unsigned WIN_COLS = 24;

  // Nine rows of one window per beat; chroma rows hold interleaved CbCr pairs
  logic valid;
  logic ready;
  logic chroma;
  logic list;
  logic [3:0] block;  // luma4x4BlkIdx of the partition's first 4x4 block
  logic [1:0] width4;  // partition width in 4-sample units, minus 1
  logic [1:0] height4;
  logic [1:0] pred_flags;  // lists the partition uses, bit 1 list 1
  logic [1:0][REF_IDX_W-1:0] ref_idx;  // the partition's reference index in each list
  mv_t mv;
  logic [4:0] row;  // first window row of the beat
  logic last;  // last beat of the window
  logic last_of_mb;
  logic [WIN_ROWS-1:0][WIN_COLS-1:0][7:0] samples;

  modport source(
      output valid,
      output chroma,
      output list,
      output block,
      output width4,
      output height4,
      output pred_flags,
      output ref_idx,
      output mv,
      output row,
      output last,
      output last_of_mb,
      output samples,
      input ready
  );

  modport sink(
      input valid,
      input chroma,
      input list,
      input block,
      input width4,
      input height4,
      input pred_flags,
      input ref_idx,
      input mv,
      input row,
      input last,
      input last_of_mb,
      input samples,
      output ready
  );
endinterface
