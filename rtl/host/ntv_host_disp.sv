// Command checks, context table and dispatch
module ntv_host_disp
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Fetched entries
    input logic entry_valid,
    output logic entry_ready,
    input cmd_entry_t entry,

    // Job table
    input logic job_free,
    input job_t next_job,
    input logic [NUM_CTX-1:0] ctx_quiet,
    input logic [NUM_CTX-1:0] ctx_fenced,
    input logic close_valid,
    input ctx_t close_ctx,
    output logic alloc_valid,
    output job_t alloc_job,
    output logic [7:0] alloc_ctx,
    output tag_t alloc_tag,
    output logic alloc_bad,
    output logic alloc_close,

    // Jobs for the stream engine
    output logic job_valid,
    input logic job_ready,
    output job_desc_t job_desc,
    output addr_t job_addr,

    // Context table
    output ctx_entry_t [NUM_CTX-1:0] ctx_entry,
    output logic busy
);

  localparam int unsigned WIDE_W = AXI_ADDR_W + 2;
  localparam logic [WIDE_W-1:0] ADDR_LIMIT = WIDE_W'(1) << AXI_ADDR_W;

  typedef enum logic [1:0] {
    S_IDLE,
    S_CHECK,
    S_DECIDE,
    S_ISSUE
  } state_e;

  state_e state;
  cmd_entry_t held;
  logic [NUM_CTX-1:0] open;
  ctx_t ctx;
  logic ctx_range_ok;
  logic known_op;
  logic [WIDE_W-1:0] dpb_bytes;
  logic fields_ok;
  logic bad;
  logic issue;

  assign entry_ready = (state == S_IDLE) && !stop;
  assign ctx = ctx_t'(held.ctx);
  assign ctx_range_ok = (held.ctx < 8'(NUM_CTX));
  assign known_op = (held.opcode >= OP_OPEN) && (held.opcode <= OP_CLOSE);

  // Latch the entry, form the DPB size, then decide
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE:   if (entry_valid && entry_ready) state <= S_CHECK;
        S_CHECK:  state <= S_DECIDE;
        S_DECIDE: state <= S_ISSUE;
        default:  if (issue) state <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid && entry_ready) begin
      held <= entry;
    end
    if (state == S_CHECK) begin
      dpb_bytes <= WIDE_W'(held.len0[SLOT_W:0]) * WIDE_W'(held.len1);
    end
  end

  // Field rules per opcode
  logic open_fields_ok;
  logic decode_fields_ok;

  assign open_fields_ok = !open[ctx] &&
      (held.len0 >= 32'(MIN_SLOTS)) && (held.len0 <= 32'(MAX_SLOTS)) &&
      (held.len1 != '0) && (held.len1[5:0] == '0) &&
      (held.addr0[5:0] == '0) && (held.addr0[63:AXI_ADDR_W] == '0) &&
      (held.addr1[5:0] == '0) && (held.addr1[63:AXI_ADDR_W] == '0) &&
      (held.len2 >= IBUF_RING_OFFSET + IBUF_MIN_RING_BYTES) && (held.len2[5:0] == '0) &&
      (WIDE_W'(held.addr0[AXI_ADDR_W-1:0]) + dpb_bytes <= ADDR_LIMIT) &&
      (WIDE_W'(held.addr1[AXI_ADDR_W-1:0]) + WIDE_W'(held.len2) <= ADDR_LIMIT);

  assign decode_fields_ok = open[ctx] && (held.addr0[63:AXI_ADDR_W] == '0) &&
      (WIDE_W'(held.addr0[AXI_ADDR_W-1:0]) + WIDE_W'(held.len0) <= ADDR_LIMIT);

  always_comb begin
    case (held.opcode)
      OP_OPEN:   fields_ok = open_fields_ok;
      OP_DECODE: fields_ok = decode_fields_ok;
      default:   fields_ok = open[ctx];
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == S_DECIDE) begin
      bad <= !known_op || !ctx_range_ok || !fields_ok;
    end
  end

  // Wait for a job number, the stream engine and the context
  logic may_issue;

  assign may_issue = (state == S_ISSUE) && !stop && job_free &&
      (bad || (!ctx_fenced[ctx] && ((held.opcode != OP_OPEN) || ctx_quiet[ctx])));
  assign job_valid = may_issue && !bad;
  assign issue = may_issue && (bad || job_ready);

  always_comb begin
    job_desc = '0;
    job_desc.kind = job_kind_e'(held.opcode - 8'd1);
    job_desc.ctx = ctx;
    job_desc.job = next_job;
    job_desc.tag = held.tag;
    job_desc.length = (held.opcode == OP_DECODE) ? held.len0 : '0;
    job_desc.addr = (held.opcode == OP_DECODE) ? held.addr0[AXI_ADDR_W-1:0] : '0;
    job_desc.slots = (held.opcode == OP_OPEN) ? held.len0[SLOT_W:0] : '0;
    job_desc.slot_bytes = (held.opcode == OP_OPEN) ? held.len1 : '0;
  end
  assign job_addr = held.addr0[AXI_ADDR_W-1:0];

  assign alloc_valid = issue;
  assign alloc_job = next_job;
  assign alloc_ctx = held.ctx;
  assign alloc_tag = held.tag;
  assign alloc_bad = bad;
  assign alloc_close = (held.opcode == OP_CLOSE);

  // Track the open state in ring order. Buffers stay registered until the CLOSE retires.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      ctx_entry <= '0;
    end else begin
      if (close_valid) begin
        ctx_entry[close_ctx].open <= 1'b0;
      end
      if (issue && !bad && held.opcode == OP_OPEN) begin
        open[ctx] <= 1'b1;
        ctx_entry[ctx].open <= 1'b1;
        ctx_entry[ctx].dpb_base <= held.addr0[AXI_ADDR_W-1:0];
        ctx_entry[ctx].slots <= held.len0[SLOT_W:0];
        ctx_entry[ctx].slot_bytes <= held.len1;
        ctx_entry[ctx].ibuf_base <= held.addr1[AXI_ADDR_W-1:0];
        ctx_entry[ctx].ibuf_bytes <= held.len2;
      end
      if (issue && !bad && held.opcode == OP_CLOSE) begin
        open[ctx] <= 1'b0;
      end
    end
  end

  assign busy = (state != S_IDLE) || entry_valid;

  // Unused entry fields
  logic unused;
  assign unused = ^{held.reserved, held.reserved0};

endmodule
