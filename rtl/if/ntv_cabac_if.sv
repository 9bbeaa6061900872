// CABAC requests between ntv_mbsyn and ntv_cabac
interface ntv_cabac_if;
  import ntv_pkg::*;

  // Slice start: load every context, then read 9 bits; engine_only skips the
  // context load (after I_PCM)
  logic init_valid;
  logic init_ready;
  slice_type_e init_slice_type;
  logic [1:0] init_idc;
  qp_t init_qp;
  logic init_engine_only;

  // Macroblock start clears the bin ceiling counters
  logic mb_start;

  // Slice cancelled: drop the request in progress, its coefficients and its response
  logic cancel;

  // Request
  logic req_valid;
  logic req_ready;
  cabac_op_e req_op;
  cabac_ctx_t req_ctx0;  // DECISION first bin; RESIDUAL context base
  cabac_ctx_t req_ctx1_if0;  // second bin when the first bin is 0
  cabac_ctx_t req_ctx1_if1;  // second bin when the first bin is 1
  logic req_two_if0;  // decode the second bin when the first bin is 0
  logic req_two_if1;  // decode the second bin when the first bin is 1
  logic [4:0] req_count;  // BYPASS bins; UEG_SUFFIX order k
  logic [3:0] req_block_cat;  // RESIDUAL ctxBlockCat
  logic [6:0] req_max_coef;  // RESIDUAL maxNumCoeff
  logic req_field;  // RESIDUAL field-coded significance contexts

  // Result of DECISION, BYPASS, TERMINATE and UEG_SUFFIX, never back-pressured
  logic rsp_valid;
  logic [15:0] rsp_bins;  // first bin in bit 0
  logic [4:0] rsp_count;
  logic [15:0] rsp_value;  // UEG_SUFFIX value

  // RESIDUAL coefficients in coding order, scan index and level
  logic coef_valid;
  logic coef_ready;
  logic [5:0] coef_index;
  logic signed [15:0] coef_level;
  logic coef_last;

  // Engine errors: bin ceiling or a read past the end of the slice data
  logic err;

  // Slice data words from the ntv_mbsyn bit reader into the engine's own buffer
  logic bits_valid;
  logic bits_ready;
  logic [31:0] bits_data;  // bit 31 first, zero past bits_count
  logic [5:0] bits_count;  // 0 to 32
  logic bits_end;  // no slice data after this word

  // Bits decoded from the buffer in the previous cycle, and the return of the rest
  logic [4:0] bits_used;
  logic bits_release;

  modport mbsyn(
      output init_valid,
      output init_slice_type,
      output init_idc,
      output init_qp,
      output init_engine_only,
      input init_ready,
      output mb_start,
      output cancel,
      output req_valid,
      output req_op,
      output req_ctx0,
      output req_ctx1_if0,
      output req_ctx1_if1,
      output req_two_if0,
      output req_two_if1,
      output req_count,
      output req_block_cat,
      output req_max_coef,
      output req_field,
      input req_ready,
      input rsp_valid,
      input rsp_bins,
      input rsp_count,
      input rsp_value,
      input coef_valid,
      input coef_index,
      input coef_level,
      input coef_last,
      output coef_ready,
      input err,
      output bits_valid,
      output bits_data,
      output bits_count,
      output bits_end,
      input bits_ready,
      input bits_used,
      input bits_release
  );

  modport engine(
      input init_valid,
      input init_slice_type,
      input init_idc,
      input init_qp,
      input init_engine_only,
      output init_ready,
      input mb_start,
      input cancel,
      input req_valid,
      input req_op,
      input req_ctx0,
      input req_ctx1_if0,
      input req_ctx1_if1,
      input req_two_if0,
      input req_two_if1,
      input req_count,
      input req_block_cat,
      input req_max_coef,
      input req_field,
      output req_ready,
      output rsp_valid,
      output rsp_bins,
      output rsp_count,
      output rsp_value,
      output coef_valid,
      output coef_index,
      output coef_level,
      output coef_last,
      input coef_ready,
      output err,
      input bits_valid,
      input bits_data,
      input bits_count,
      input bits_end,
      output bits_ready,
      output bits_used,
      output bits_release
  );
endinterface
