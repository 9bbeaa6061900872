// Niteroi-VDEC shared definitions
package ntv_pkg;

  // The testbench and register header share these constants, so some are unused in the RTL
  /* verilator lint_off UNUSEDPARAM */

  // AXI4 master and AXI4-Lite slave
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned BURST_BYTES = 64;
  localparam int unsigned BURST_BEATS = 2;
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 32;

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Memory clients, one AXI ID each
  localparam int unsigned NUM_RD_CLIENTS = 6;
  localparam int unsigned NUM_WR_CLIENTS = 6;
  localparam int unsigned RD_HOST_CMD = 0;
  localparam int unsigned RD_HOST_DMA = 1;
  localparam int unsigned RD_NAL_PS = 2;
  localparam int unsigned RD_BECTL_REC = 3;
  localparam int unsigned RD_MVP_COL = 4;
  localparam int unsigned RD_REFC = 5;
  localparam int unsigned WR_HOST_CPL = 0;
  localparam int unsigned WR_NAL_PS = 1;
  localparam int unsigned WR_MBSYN_REC = 2;
  localparam int unsigned WR_MVP_MOTION = 3;
  localparam int unsigned WR_DBF_PIXEL = 4;
  localparam int unsigned WR_DPB_DESC = 5;

  // Contexts and jobs
  localparam int unsigned NUM_CTX = 16;
  localparam int unsigned CTX_W = 4;
  localparam int unsigned JOB_W = 4;
  localparam int unsigned NUM_JOBS = 16;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [31:0] tag_t;

  // Picture and DPB limits
  localparam int unsigned MAX_WIDTH = 4096;
  localparam int unsigned MAX_HEIGHT = 2304;
  localparam int unsigned MAX_MB_COLS = 256;
  localparam int unsigned MAX_MB_ROWS = 144;
  localparam int unsigned MAX_MBS = 36864;
  localparam int unsigned MB_ADDR_W = 16;
  localparam int unsigned MB_COLS_W = 9;
  localparam int unsigned MB_POS_W = 8;
  localparam int unsigned MIN_SLOTS = 3;
  localparam int unsigned MAX_SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned MAX_REFS = 32;
  localparam int unsigned REF_IDX_W = 5;
  localparam int unsigned SERIAL_W = 16;
  localparam int unsigned QP_W = 6;

  typedef logic [MB_ADDR_W-1:0] mb_addr_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SERIAL_W-1:0] serial_t;
  typedef logic [REF_IDX_W-1:0] ref_idx_t;
  typedef logic [QP_W-1:0] qp_t;
  typedef logic signed [31:0] poc_t;

  // Watchdogs and ceilings
  localparam int unsigned MB_COEF_BIN_CEILING = 18432;
  localparam int unsigned MB_OTHER_BIN_CEILING = 4096;
  localparam int unsigned FE_WATCHDOG_CYCLES = 65536;
  localparam int unsigned BE_WATCHDOG_CYCLES = 65536;

  // ------------------------------------------------------------------
  // Register map (byte offsets on the AXI4-Lite slave)
  // ------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_BASE_LO = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_BASE_HI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_SIZE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_TAIL = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_HEAD = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_BASE_LO = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_BASE_HI = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_SIZE = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_TAIL = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_HEAD = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_FATAL_INFO = 12'h058;

  localparam logic [31:0] ID_VALUE = 32'h4E54_5644;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // STATUS and IRQ bits
  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_FATAL_BIT = 1;
  localparam int unsigned IRQ_CPL_BIT = 0;
  localparam int unsigned IRQ_FATAL_BIT = 1;
  localparam int unsigned IRQ_IDLE_BIT = 2;

  typedef enum logic [3:0] {
    FATAL_NONE = 4'd0,
    FATAL_CMD_READ = 4'd1,
    FATAL_CPL_WRITE = 4'd2,
    FATAL_WRITE_GUARD = 4'd3
  } fatal_e;

  // ------------------------------------------------------------------
  // Command ring entry, 64 bytes, byte 0 in bits 7:0
  // ------------------------------------------------------------------
  typedef enum logic [7:0] {
    OP_OPEN = 8'd1,
    OP_DECODE = 8'd2,
    OP_FLUSH = 8'd3,
    OP_CLOSE = 8'd4
  } opcode_e;

  typedef struct packed {
    logic [223:0] reserved;  // bytes 36 to 63
    logic [31:0] len2;  // OPEN ibuf length in bytes
    logic [31:0] len1;  // OPEN slot size in bytes
    logic [31:0] len0;  // OPEN slots, DECODE byte length
    logic [63:0] addr1;  // OPEN ibuf base
    logic [63:0] addr0;  // OPEN DPB base, DECODE bitstream address
    tag_t tag;
    logic [15:0] reserved0;
    logic [7:0] ctx;
    logic [7:0] opcode;
  } cmd_entry_t;

  // ------------------------------------------------------------------
  // Completion ring entry, 32 bytes
  // ------------------------------------------------------------------
  typedef enum logic [7:0] {
    CPL_PIC = 8'd1,
    CPL_DONE = 8'd2
  } cpl_kind_e;

  typedef enum logic [7:0] {
    ST_OK = 8'd0,
    ST_CONCEALED = 8'd1,
    ST_BUS_ERROR = 8'd2,
    ST_TIMEOUT = 8'd3,
    ST_ABORTED = 8'd4,
    ST_UNSUPPORTED = 8'd5,
    ST_BAD_COMMAND = 8'd6
  } status_e;

  typedef enum logic [7:0] {
    PS_FRAME = 8'd0,
    PS_TOP = 8'd1,
    PS_BOTTOM = 8'd2,
    PS_PAIR = 8'd3,
    PS_MBAFF = 8'd4
  } pic_struct_e;

  // PIC: word2 = POC, word3 = errmb. DONE: word2 = slices, word3 = bad slices.
  typedef struct packed {
    logic [127:0] reserved;  // bytes 16 to 31
    logic [31:0] word3;
    logic [31:0] word2;
    tag_t tag;
    logic [7:0] slot;  // PIC only
    logic [7:0] code;  // PIC structure or DONE status
    logic [7:0] ctx;
    logic [7:0] kind;
  } cpl_entry_t;

  // ------------------------------------------------------------------
  // Jobs as they travel from ntv_host into the front end
  // ------------------------------------------------------------------
  typedef enum logic [1:0] {
    JOB_OPEN = 2'd0,
    JOB_DECODE = 2'd1,
    JOB_FLUSH = 2'd2,
    JOB_CLOSE = 2'd3
  } job_kind_e;

  typedef struct packed {
    job_kind_e kind;
    ctx_t ctx;
    job_t job;
    tag_t tag;
    logic [31:0] length;  // DECODE byte length
    addr_t addr;  // DECODE bitstream address
    logic [SLOT_W:0] slots;  // OPEN
    logic [31:0] slot_bytes;  // OPEN
  } job_desc_t;

  // Per-context buffers as registered by OPEN
  typedef struct packed {
    logic open;
    addr_t dpb_base;
    logic [SLOT_W:0] slots;
    logic [31:0] slot_bytes;
    addr_t ibuf_base;
    logic [31:0] ibuf_bytes;
  } ctx_entry_t;

  // ------------------------------------------------------------------
  // Intermediate buffer layout (offsets from ibuf base)
  // ------------------------------------------------------------------
  localparam int unsigned NUM_SPS = 32;
  localparam int unsigned NUM_PPS = 256;
  localparam int unsigned SPS_REC_BYTES = 2048;
  localparam int unsigned PPS_REC_BYTES = 512;
  localparam logic [31:0] IBUF_SPS_OFFSET = 32'h0000_0000;
  localparam logic [31:0] IBUF_PPS_OFFSET = 32'h0001_0000;
  localparam logic [31:0] IBUF_HEADER_OFFSET = 32'h0003_0000;
  localparam logic [31:0] IBUF_RING_OFFSET = 32'h0004_0000;
  localparam logic [31:0] IBUF_MIN_RING_BYTES = 32'h0001_0000;
  localparam int unsigned RING_WORD_BYTES = 32;

  // ------------------------------------------------------------------
  // DPB slot layout
  // ------------------------------------------------------------------
  localparam int unsigned PAGE_BYTES = 2048;
  localparam int unsigned PAGE_LUMA_OFFSET = 0;
  localparam int unsigned PAGE_CHROMA_OFFSET = 1024;
  localparam int unsigned PAGE_MOTION_OFFSET = 1536;
  localparam int unsigned MOTION_MB_BYTES = 128;
  localparam int unsigned DESC_BYTES = 64;

  typedef enum logic [7:0] {
    EMAP_DECODED = 8'd0,
    EMAP_CONCEALED = 8'd1,
    EMAP_SUBSTITUTED = 8'd2,
    EMAP_ERROR_REF = 8'd3
  } emap_e;

  // Picture descriptor, first 32 bytes of the 64-byte descriptor
  typedef struct packed {
    logic [31:0] errmb;
    poc_t poc;
    logic [15:0] crop_bottom;
    logic [15:0] crop_top;
    logic [15:0] crop_right;
    logic [15:0] crop_left;
    logic [15:0] height;
    logic [15:0] width;
    logic [7:0] chroma_format;
    logic [7:0] structure;
    serial_t serial;
    logic [63:0] reserved;
  } pic_desc_t;

  // ------------------------------------------------------------------
  // Syntax ring records, 32-byte words, byte 0 is the record kind
  // ------------------------------------------------------------------
  typedef enum logic [7:0] {
    REC_PIC = 8'd1,
    REC_SLICE = 8'd2,
    REC_MB = 8'd3,
    REC_CONCEAL = 8'd4,
    REC_END = 8'd5,
    REC_ABORT = 8'd6
  } rec_kind_e;

  localparam int unsigned SLICE_REC_WORDS = 56;
  localparam int unsigned SLICE_SCALING_WORD = 1;
  localparam int unsigned SLICE_LIST0_WORD = 8;
  localparam int unsigned SLICE_LIST1_WORD = 24;
  localparam int unsigned SLICE_WEIGHT0_WORD = 40;
  localparam int unsigned SLICE_WEIGHT1_WORD = 48;
  localparam int unsigned MB_MVD_WORDS = 4;
  localparam int unsigned MB_PCM_WORDS = 12;
  localparam int unsigned MB_MAX_COEFS = 408;
  localparam int unsigned COEF_PAIRS_PER_WORD = 8;

  typedef enum logic [1:0] {
    SLICE_P = 2'd0,
    SLICE_B = 2'd1,
    SLICE_I = 2'd2
  } slice_type_e;

  typedef enum logic [1:0] {
    FIELD_FRAME = 2'd0,
    FIELD_TOP = 2'd1,
    FIELD_BOTTOM = 2'd2
  } parity_e;

  // Picture record, one word
  typedef struct packed {
    logic [84:0] reserved;
    logic nal_ref;
    logic idr;
    logic second_field;
    logic mbaff;
    logic frame_mbs_only;
    logic [1:0] chroma_format;  // 0 monochrome, 1 4:2:0
    parity_e structure;
    poc_t poc_bottom;
    poc_t poc_top;
    serial_t serial;
    logic [MB_POS_W-1:0] height_mbs;  // frame height
    logic [MB_COLS_W-1:0] width_mbs;
    logic [SLOT_W-1:0] slot;
    job_t job;
    ctx_t ctx;
    logic [3:0] reserved_ctx;
    logic [31:0] pic_num;
    logic [7:0] words;
    rec_kind_e kind;
  } pic_rec_t;

  // Slice record word 0
  typedef struct packed {
    logic [99:0] reserved;
    logic end_mb_valid;  // next slice of the same picture found ahead
    mb_addr_t end_mb;  // its first macroblock address, in CurrMbAddr units
    logic [5:0] num_ref_l1;  // active entries, 0 to 32
    logic [5:0] num_ref_l0;
    logic [2:0] chroma_log2_denom;
    logic [2:0] luma_log2_denom;
    logic [1:0] weighted_bipred_idc;
    logic weighted_pred;
    logic direct_spatial;
    logic direct_8x8_inference;
    logic transform_8x8_mode;
    logic constrained_intra;
    logic signed [3:0] beta_offset_div2;
    logic signed [3:0] alpha_offset_div2;
    logic [1:0] disable_deblocking;
    logic signed [4:0] second_chroma_qp_offset;
    logic signed [4:0] chroma_qp_offset;
    qp_t slice_qp;
    logic [1:0] cabac_init_idc;
    logic cabac;
    logic mbaff;
    parity_e structure;
    slice_type_e slice_type;
    mb_addr_t first_mb;
    logic [15:0] slice_num;
    logic [31:0] reserved1;
    logic [7:0] words;
    rec_kind_e kind;
  } slice_rec_t;

  // Reference list entry, 128 bits, two per word
  typedef struct packed {
    logic [36:0] reserved;
    logic errored;
    logic substitute;
    logic long_term;
    parity_e parity;
    logic valid;
    slot_t slot;
    serial_t serial;
    poc_t poc_bottom;
    poc_t poc_top;
  } ref_entry_t;

  // Explicit weight entry, 64 bits, four per word
  typedef struct packed {
    logic [10:0] reserved;
    logic chroma_flag;
    logic luma_flag;
    logic signed [7:0] cr_offset;
    logic signed [8:0] cr_weight;
    logic signed [7:0] cb_offset;
    logic signed [8:0] cb_weight;
    logic signed [7:0] luma_offset;
    logic signed [8:0] luma_weight;
  } weight_entry_t;

  // Macroblock classes
  typedef enum logic [3:0] {
    MB_I4X4 = 4'd0,
    MB_I8X8 = 4'd1,
    MB_I16X16 = 4'd2,
    MB_IPCM = 4'd3,
    MB_INTER = 4'd4,
    MB_P_SKIP = 4'd5,
    MB_B_SKIP = 4'd6,
    MB_B_DIRECT = 4'd7
  } mb_class_e;

  typedef enum logic [1:0] {
    PART_16X16 = 2'd0,
    PART_16X8 = 2'd1,
    PART_8X16 = 2'd2,
    PART_8X8 = 2'd3
  } part_e;

  typedef enum logic [1:0] {
    SUB_8X8 = 2'd0,
    SUB_8X4 = 2'd1,
    SUB_4X8 = 2'd2,
    SUB_4X4 = 2'd3
  } sub_part_e;

  // Prediction direction of a partition; PRED_DIRECT marks direct sub-macroblocks
  typedef enum logic [1:0] {
    PRED_DIRECT = 2'd0,
    PRED_L0 = 2'd1,
    PRED_L1 = 2'd2,
    PRED_BI = 2'd3
  } pred_e;

  typedef enum logic [1:0] {
    CONCEAL_NONE = 2'd0,
    CONCEAL_TEMPORAL = 2'd1,
    CONCEAL_SPATIAL = 2'd2
  } conceal_e;

  // Macroblock record word 0; MVD words, coefficient words and PCM words follow
  typedef struct packed {
    logic [26:0] reserved;
    emap_e emap;
    logic [8:0] coef_count;
    logic [15:0] nonzero;  // per luma 4x4 block, luma4x4BlkIdx order
    logic [5:0] cbp;
    logic field;
    logic transform_8x8;
    qp_t qp;
    logic [1:0][3:0][REF_IDX_W-1:0] ref_idx;  // [list][8x8]
    logic [15:0][3:0] intra_modes;  // luma4x4BlkIdx order; 8x8 mode in all four entries
    logic [1:0] intra_chroma_mode;
    logic [1:0] intra16_mode;
    logic [3:0][1:0] sub_pred;  // pred_e per 8x8
    logic [3:0][1:0] sub_part;  // sub_part_e per 8x8
    logic [1:0][1:0] part_pred;  // pred_e per partition
    part_e part;
    mb_class_e mb_class;
    logic [MB_POS_W-1:0] mb_y;
    logic [MB_POS_W-1:0] mb_x;
    mb_addr_t mb_addr;
    logic [7:0] words;
    rec_kind_e kind;
  } mb_rec_t;

  // Motion vector and MVD, quarter samples
  typedef struct packed {
    logic signed [15:0] y;
    logic signed [15:0] x;
  } mv_t;

  // Coefficient pair, 32 bits, eight per word
  typedef struct packed {
    logic signed [15:0] level;
    logic [1:0] reserved;
    logic [5:0] block;
    logic [1:0] reserved1;
    logic [5:0] position;  // raster position after inverse scan
  } coef_pair_t;

  // Frame zig-zag scans, scan index to raster position
  localparam logic [15:0][3:0] ZIGZAG_4X4 = {
    4'd15,
    4'd14,
    4'd11,
    4'd7,
    4'd10,
    4'd13,
    4'd12,
    4'd9,
    4'd6,
    4'd3,
    4'd2,
    4'd5,
    4'd8,
    4'd4,
    4'd1,
    4'd0
  };

  localparam logic [63:0][5:0] ZIGZAG_8X8 = {
    6'd63,
    6'd62,
    6'd55,
    6'd47,
    6'd54,
    6'd61,
    6'd60,
    6'd53,
    6'd46,
    6'd39,
    6'd31,
    6'd38,
    6'd45,
    6'd52,
    6'd59,
    6'd58,
    6'd51,
    6'd44,
    6'd37,
    6'd30,
    6'd23,
    6'd15,
    6'd22,
    6'd29,
    6'd36,
    6'd43,
    6'd50,
    6'd57,
    6'd56,
    6'd49,
    6'd42,
    6'd35,
    6'd28,
    6'd21,
    6'd14,
    6'd7,
    6'd6,
    6'd13,
    6'd20,
    6'd27,
    6'd34,
    6'd41,
    6'd48,
    6'd40,
    6'd33,
    6'd26,
    6'd19,
    6'd12,
    6'd5,
    6'd4,
    6'd11,
    6'd18,
    6'd25,
    6'd32,
    6'd24,
    6'd17,
    6'd10,
    6'd3,
    6'd2,
    6'd9,
    6'd16,
    6'd8,
    6'd1,
    6'd0
  };

  // Coefficient block ids
  localparam logic [5:0] BLK_LUMA_DC = 6'd16;
  localparam logic [5:0] BLK_CB_DC = 6'd17;
  localparam logic [5:0] BLK_CR_DC = 6'd18;
  localparam logic [5:0] BLK_CB_AC = 6'd20;
  localparam logic [5:0] BLK_CR_AC = 6'd24;

  // Conceal-run record, one word
  typedef struct packed {
    logic [45:0] reserved;
    ref_entry_t ref_pic;
    conceal_e mode;
    logic [15:0] count;
    mb_addr_t first_mb;
    logic [31:0] reserved1;
    logic [7:0] words;
    rec_kind_e kind;
  } conceal_rec_t;

  // End-of-picture and abort records, one word
  typedef struct packed {
    logic [175:0] reserved;
    logic [15:0] bad_slices;
    logic [15:0] slices;
    logic [31:0] errmb;
    logic [7:0] words;
    rec_kind_e kind;
  } end_rec_t;

  // ------------------------------------------------------------------
  // Front end control
  // ------------------------------------------------------------------
  localparam int unsigned MAX_MMCO = 32;
  localparam int unsigned MAX_LIST_MODS = 33;

  typedef struct packed {
    logic [1:0] idc;  // modification_of_pic_nums_idc; entries after the last one hold 3
    logic [16:0] value;  // abs_diff_pic_num_minus1 or long_term_pic_num
  } list_mod_t;

  typedef struct packed {
    logic [2:0] op;
    logic [16:0] diff_pic_nums_minus1;
    logic [4:0] long_term_pic_num;
    logic [4:0] long_term_frame_idx;
    logic [5:0] max_long_term_frame_idx_plus1;
  } mmco_t;

  // Sequence facts ntv_dpb needs from the active SPS
  typedef struct packed {
    logic usable;
    logic [7:0] profile_idc;
    logic [7:0] level_idc;
    logic [1:0] chroma_format;
    logic [4:0] log2_max_frame_num;
    logic [1:0] poc_type;
    logic [4:0] log2_max_poc_lsb;
    logic delta_always_zero;
    logic signed [31:0] offset_for_non_ref_pic;
    logic signed [31:0] offset_for_top_to_bottom;
    logic [7:0] num_ref_frames_in_poc_cycle;
    logic [5:0] max_num_ref_frames;
    logic gaps_allowed;
    logic frame_mbs_only;
    logic mbaff;
    logic direct_8x8_inference;
    logic [MB_COLS_W-1:0] width_mbs;
    logic [MB_POS_W-1:0] height_mbs;  // frame height
    logic [15:0] crop_left;
    logic [15:0] crop_right;
    logic [15:0] crop_top;
    logic [15:0] crop_bottom;
    logic [5:0] dpb_frames;  // max_dec_frame_buffering or the level limit
    logic [5:0] num_reorder_frames;
    logic [31:0] slot_bytes_needed;
  } seq_info_t;

  // Parsed slice header fields for picture management
  typedef struct packed {
    logic [7:0] sps_id;
    logic [7:0] pps_id;
    logic [4:0] nal_unit_type;
    logic [1:0] nal_ref_idc;
    logic idr;
    slice_type_e slice_type;
    mb_addr_t first_mb;
    logic [15:0] frame_num;
    logic field_pic;
    logic bottom_field;
    logic [15:0] idr_pic_id;
    logic [15:0] poc_lsb;
    logic signed [31:0] delta_poc_bottom;
    logic signed [31:0] delta_poc0;
    logic signed [31:0] delta_poc1;
    logic [5:0] num_ref_l0;
    logic [5:0] num_ref_l1;
    logic mod_l0;
    logic mod_l1;
    list_mod_t [MAX_LIST_MODS-1:0] mods_l0;
    list_mod_t [MAX_LIST_MODS-1:0] mods_l1;
    logic no_output_of_prior_pics;
    logic long_term_reference;
    logic adaptive_marking;
    logic [5:0] mmco_count;
    mmco_t [MAX_MMCO-1:0] mmcos;
    logic has_mmco5;
    seq_info_t seq;
  } slice_ctl_t;

  // Front end events from ntv_nal to ntv_dpb
  typedef enum logic [1:0] {
    FE_EVT_JOB_START = 2'd0,
    FE_EVT_SLICE = 2'd1,
    FE_EVT_JOB_END = 2'd2
  } fe_evt_e;

  // Slice outcome from ntv_mbsyn
  typedef struct packed {
    ctx_t ctx;
    job_t job;
    logic bad;
    mb_addr_t first_mb;
    logic [16:0] mb_count;  // macroblocks committed to the ring
  } slice_result_t;

  // Picture queue entry from the front end to the back end
  typedef struct packed {
    ctx_t ctx;
    job_t job;
    logic [31:0] ring_offset;  // byte offset of the picture record in the ring
  } picq_entry_t;

  // Picture completion from ntv_dbf. A picture abandoned by the back end on its own (watchdog or
  // a record it cannot parse) has timeout set as well as aborted.
  typedef struct packed {
    ctx_t ctx;
    job_t job;
    slot_t slot;
    serial_t serial;
    logic [31:0] errmb;
    logic aborted;
    logic timeout;
  } pic_done_t;

  // ------------------------------------------------------------------
  // Back end pipeline
  // ------------------------------------------------------------------
  localparam int unsigned BE_STEPS = 7;
  localparam int unsigned SLICE_SLOTS = 8;
  localparam int unsigned SLICE_SLOT_W = 3;

  typedef struct packed {
    logic [SLICE_SLOT_W-1:0] slice_slot;
    conceal_e conceal;
    logic last_in_pic;
    mb_rec_t rec;
  } mb_ctrl_t;

  // Motion of one 4x4 block
  typedef struct packed {
    logic [1:0] pred_flags;  // bit 0 list 0, bit 1 list 1
    logic [1:0][REF_IDX_W-1:0] ref_idx;
    mv_t [1:0] mv;
  } blk_motion_t;

  typedef struct packed {
    mb_addr_t mb_addr;
    logic [MB_POS_W-1:0] mb_x;
    logic [MB_POS_W-1:0] mb_y;
    logic [SLICE_SLOT_W-1:0] slice_slot;
    logic intra;
    logic field;
    blk_motion_t [15:0] blocks;  // luma4x4BlkIdx order
  } mb_motion_t;

  // Broadcast record word kinds from ntv_bectl
  typedef enum logic [2:0] {
    BC_PIC = 3'd0,
    BC_SLICE = 3'd1,
    BC_MB_HEADER = 3'd2,
    BC_MB_MVD = 3'd3,
    BC_MB_COEF = 3'd4,
    BC_MB_PCM = 3'd5,
    BC_CONCEAL = 3'd6
  } bc_kind_e;

  // CABAC requests from ntv_mbsyn
  localparam int unsigned CABAC_CTX_COUNT = 1024;
  localparam int unsigned CABAC_CTX_W = 10;
  typedef logic [CABAC_CTX_W-1:0] cabac_ctx_t;

  typedef enum logic [2:0] {
    CABAC_DECISION = 3'd0,  // one or two context-coded bins
    CABAC_BYPASS = 3'd1,  // a run of bypass bins
    CABAC_TERMINATE = 3'd2,
    CABAC_UEG_SUFFIX = 3'd3,  // Exp-Golomb suffix in bypass bins, order k
    CABAC_RESIDUAL = 3'd4  // a whole residual block
  } cabac_op_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
