// Picture manager definitions
package ntv_dpb_pkg;
  import ntv_pkg::*;

  // DPB table entry; a non-existing frame of a frame_num gap points at a substitute slot
  typedef struct packed {
    logic used;  // holds a picture that is a reference or waits for output
    logic [SLOT_W-1:0] slot;
    logic non_existing;
    logic [1:0] fields;  // fields decoded, bit 0 top and bit 1 bottom
    pic_struct_e structure;
    logic [1:0] short_fields;  // fields marked short-term, as in fields
    logic [1:0] long_fields;
    logic [3:0] long_idx;
    logic out_needed;
    logic errored;
    logic [15:0] frame_num;
    poc_t poc_top;
    poc_t poc_bottom;
    serial_t serial;
    tag_t tag;
    logic [15:0] errmb;
  } dpb_entry_t;

  // Per-context picture order and frame number state
  typedef struct packed {
    logic table_valid;
    logic [31:0] prev_poc_msb;
    logic [15:0] prev_poc_lsb;
    logic [15:0] prev_frame_num;
    logic [15:0] prev_ref_frame_num;
    logic [31:0] prev_frame_num_offset;
    logic prev_mmco5;
    serial_t serial;
    logic [4:0] max_long_idx_plus1;
    serial_t done_serial;
    serial_t release_serial;
    logic field_open;  // a first field waits for its second
    logic field_bottom;
    logic field_ref;
    logic [15:0] field_frame_num;
    logic [SLOT_W-1:0] field_entry;
  } ctx_state_t;

  // Output queue entry
  typedef struct packed {
    ctx_t ctx;
    job_t job;
    logic [SLOT_W-1:0] slot;
    tag_t tag;
    poc_t poc;
    pic_struct_e structure;
    logic [15:0] errmb;
  } out_entry_t;

  // Record word source
  typedef enum logic [2:0] {
    REC_SEL_NONE,
    REC_SEL_PIC,
    REC_SEL_CONCEAL,
    REC_SEL_WORD0,
    REC_SEL_PASS,
    REC_SEL_LIST,
    REC_SEL_END
  } rec_sel_e;

  // Sort key of a list candidate: class then value, smallest first
  typedef logic [33:0] list_key_t;

  // Picture order count of a frame
  function automatic poc_t frame_poc(input poc_t top, input poc_t bottom);
    return (top < bottom) ? top : bottom;
  endfunction

  // FrameNumWrap (H.264 8.2.4.1)
  function automatic logic signed [17:0] wrap_of(
      input logic [15:0] frame_num, input logic [15:0] current, input logic [16:0] max_num);
    return (frame_num > current) ? 18'(frame_num) - 18'(max_num) : 18'(frame_num);
  endfunction

endpackage
