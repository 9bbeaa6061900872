// Driver tasks for the command and completion rings

// Included inside a testbench module that imports ntv_pkg and has clk, irq, an
// ntv_axil_master_bfm named u_axil and an ntv_axi_mem_bfm named u_axi_mem.

typedef struct {
  int ctx;
  longint tag;
  int opcode;
  int exp_status;  // -1 accepts any status
} drv_expect_t;

typedef struct {
  int ctx;
  longint tag;
  int slot;
  int poc;
  int structure;
  int errmb;
} drv_pic_t;

typedef struct {
  int ctx;
  longint tag;
  int status;
  int slices;
  int bad_slices;
} drv_done_t;

longint unsigned drv_cmd_base = 0;
longint unsigned drv_cpl_base = 0;
int unsigned drv_cmd_entries = 0;
int unsigned drv_cpl_entries = 0;
int unsigned drv_cmd_tail = 0;
int unsigned drv_cpl_head = 0;
drv_expect_t drv_expect[$];
drv_pic_t drv_pics[$];
drv_done_t drv_dones[$];
int unsigned drv_errors = 0;
int unsigned drv_poll_cycles = 400;
bit drv_verbose = 1;
bit drv_monitor_on = 0;

// A slow driver polls at most every drv_min_gap cycles, whatever the interrupt says
int unsigned drv_min_gap = 20;

// Submissions give up once drv_abort is set, for a decoder that has stopped fetching
bit drv_abort = 0;

// Times the driver found a ring full
int unsigned drv_cmd_full = 0;
int unsigned drv_cpl_full = 0;

function automatic string drv_status_name(int status);
  case (status)
    ST_OK: return "OK";
    ST_CONCEALED: return "CONCEALED";
    ST_BUS_ERROR: return "BUS_ERROR";
    ST_TIMEOUT: return "TIMEOUT";
    ST_ABORTED: return "ABORTED";
    ST_UNSUPPORTED: return "UNSUPPORTED";
    ST_BAD_COMMAND: return "BAD_COMMAND";
    default: return $sformatf("status%0d", status);
  endcase
endfunction

function automatic string drv_struct_name(int structure);
  case (structure)
    PS_FRAME: return "frame";
    PS_TOP: return "top";
    PS_BOTTOM: return "bottom";
    PS_PAIR: return "pair";
    PS_MBAFF: return "mbaff";
    default: return $sformatf("struct%0d", structure);
  endcase
endfunction

// Program both rings and set the global enable
task automatic drv_init(input longint unsigned cmd_base, input int unsigned cmd_entries,
                        input longint unsigned cpl_base, input int unsigned cpl_entries);
  drv_cmd_base = cmd_base;
  drv_cmd_entries = cmd_entries;
  drv_cpl_base = cpl_base;
  drv_cpl_entries = cpl_entries;
  drv_cmd_tail = 0;
  drv_cpl_head = 0;
  u_axi_mem.mem_fill(cpl_base, cpl_entries * 32, 8'h00);
  u_axil.axil_write(REG_CTRL, 32'h0);
  u_axil.axil_write(REG_CMD_BASE_LO, cmd_base[31:0]);
  u_axil.axil_write(REG_CMD_BASE_HI, cmd_base[63:32]);
  u_axil.axil_write(REG_CMD_SIZE, cmd_entries);
  u_axil.axil_write(REG_CPL_BASE_LO, cpl_base[31:0]);
  u_axil.axil_write(REG_CPL_BASE_HI, cpl_base[63:32]);
  u_axil.axil_write(REG_CPL_SIZE, cpl_entries);
  u_axil.axil_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.axil_write(REG_IRQ_ENABLE, (1 << IRQ_CPL_BIT) | (1 << IRQ_FATAL_BIT));
  u_axil.axil_write(REG_CTRL, 32'h1);
endtask

// Write one 64-byte entry into the command ring and move the tail
task automatic drv_submit(input logic [7:0] opcode, input logic [7:0] ctx, input logic [31:0] tag,
                          input logic [63:0] addr0, input logic [63:0] addr1,
                          input logic [31:0] len0, input logic [31:0] len1,
                          input logic [31:0] len2, input int exp_status);
  logic [31:0] head;
  longint unsigned entry;
  drv_expect_t expect_entry;

  // Wait for a free entry
  u_axil.axil_read(REG_CMD_HEAD, head);
  if ((drv_cmd_tail + 1) % drv_cmd_entries == head) drv_cmd_full++;
  while ((drv_cmd_tail + 1) % drv_cmd_entries == head && !drv_abort) begin
    repeat (drv_poll_cycles) @(posedge clk);
    u_axil.axil_read(REG_CMD_HEAD, head);
  end
  if (drv_abort) return;

  // Fill the entry
  entry = drv_cmd_base + longint'(drv_cmd_tail) * 64;
  u_axi_mem.mem_fill(entry, 64, 8'h00);
  u_axi_mem.mem_write8(entry + 0, opcode);
  u_axi_mem.mem_write8(entry + 1, ctx);
  u_axi_mem.mem_write32(entry + 4, tag);
  u_axi_mem.mem_write64(entry + 8, addr0);
  u_axi_mem.mem_write64(entry + 16, addr1);
  u_axi_mem.mem_write32(entry + 24, len0);
  u_axi_mem.mem_write32(entry + 28, len1);
  u_axi_mem.mem_write32(entry + 32, len2);
  expect_entry.ctx = int'(ctx);
  expect_entry.tag = longint'(tag);
  expect_entry.opcode = int'(opcode);
  expect_entry.exp_status = exp_status;
  drv_expect.push_back(expect_entry);

  // Hand it to the decoder
  drv_cmd_tail = (drv_cmd_tail + 1) % drv_cmd_entries;
  u_axil.axil_write(REG_CMD_TAIL, drv_cmd_tail);
endtask

task automatic cmd_open(input int ctx, input longint unsigned dpb, input int slots,
                        input int unsigned slot_bytes, input longint unsigned ibuf,
                        input int unsigned ibuf_len, input int unsigned tag,
                        input int exp_status = -1);
  if (drv_verbose)
    $display("[%0t] OPEN ctx=%0d dpb=0x%0h slots=%0d ibuf=0x%0h ibuf_len=%0d tag=%0d", $time, ctx,
             dpb, slots, ibuf, ibuf_len, tag);
  drv_submit(OP_OPEN, 8'(ctx), tag, dpb, ibuf, 32'(slots), slot_bytes, ibuf_len, exp_status);
endtask

task automatic cmd_decode(input int ctx, input longint unsigned bs_addr, input int unsigned len,
                          input int unsigned tag, input int exp_status = -1);
  if (drv_verbose)
    $display("[%0t] DECODE ctx=%0d bs=0x%0h len=%0d tag=%0d", $time, ctx, bs_addr, len, tag);
  drv_submit(OP_DECODE, 8'(ctx), tag, bs_addr, 64'h0, len, 32'h0, 32'h0, exp_status);
endtask

task automatic cmd_flush(input int ctx, input int unsigned tag, input int exp_status = -1);
  if (drv_verbose) $display("[%0t] FLUSH ctx=%0d tag=%0d", $time, ctx, tag);
  drv_submit(OP_FLUSH, 8'(ctx), tag, 64'h0, 64'h0, 32'h0, 32'h0, 32'h0, exp_status);
endtask

task automatic cmd_close(input int ctx, input int unsigned tag, input int exp_status = -1);
  if (drv_verbose) $display("[%0t] CLOSE ctx=%0d tag=%0d", $time, ctx, tag);
  drv_submit(OP_CLOSE, 8'(ctx), tag, 64'h0, 64'h0, 32'h0, 32'h0, 32'h0, exp_status);
endtask

// Read every visible completion entry, check it and return it to the decoder
task automatic drv_cpl_poll();
  logic [31:0] tail;
  longint unsigned entry;
  int kind;
  int ctx;
  int code;
  int slot;
  longint tag;
  int word2;
  int word3;
  drv_expect_t expect_entry;
  drv_pic_t pic;
  drv_done_t done;

  // Clear the interrupt before reading the tail, so no entry is missed
  u_axil.axil_write(REG_IRQ_STATUS, 1 << IRQ_CPL_BIT);
  u_axil.axil_read(REG_CPL_TAIL, tail);
  if (tail >= drv_cpl_entries) begin
    $error("CPL_TAIL %0d is outside a ring of %0d entries", tail, drv_cpl_entries);
    drv_errors++;
    return;
  end
  if ((tail + 1) % drv_cpl_entries == drv_cpl_head) drv_cpl_full++;
  while (drv_cpl_head != tail) begin
    entry = drv_cpl_base + longint'(drv_cpl_head) * 32;
    kind = int'(u_axi_mem.mem_read8(entry + 0));
    ctx = int'(u_axi_mem.mem_read8(entry + 1));
    code = int'(u_axi_mem.mem_read8(entry + 2));
    slot = int'(u_axi_mem.mem_read8(entry + 3));
    tag = longint'(u_axi_mem.mem_read32(entry + 4));
    word2 = int'(u_axi_mem.mem_read32(entry + 8));
    word3 = int'(u_axi_mem.mem_read32(entry + 12));
    if (kind == CPL_PIC) begin
      if (drv_verbose)
        $display("[%0t] PIC ctx=%0d tag=%0d slot=%0d poc=%0d struct=%s errmb=%0d", $time, ctx,
                 tag, slot, word2, drv_struct_name(code), word3);
      pic.ctx = ctx;
      pic.tag = tag;
      pic.slot = slot;
      pic.poc = word2;
      pic.structure = code;
      pic.errmb = word3;
      drv_pics.push_back(pic);
    end else if (kind == CPL_DONE) begin
      if (drv_verbose)
        $display("[%0t] DONE ctx=%0d tag=%0d status=%s slices=%0d bad_slices=%0d", $time, ctx,
                 tag, drv_status_name(code), word2, word3);
      done.ctx = ctx;
      done.tag = tag;
      done.status = code;
      done.slices = word2;
      done.bad_slices = word3;
      drv_dones.push_back(done);
      if (drv_expect.size() == 0) begin
        $error("DONE ctx=%0d tag=%0d without an outstanding command", ctx, tag);
        drv_errors++;
      end else begin
        expect_entry = drv_expect.pop_front();
        if (expect_entry.ctx != ctx || expect_entry.tag != tag) begin
          $error("DONE ctx=%0d tag=%0d out of order, expected ctx=%0d tag=%0d", ctx, tag,
                 expect_entry.ctx, expect_entry.tag);
          drv_errors++;
        end else if (expect_entry.exp_status >= 0 && expect_entry.exp_status != code) begin
          $error("DONE ctx=%0d tag=%0d status %s, expected %s", ctx, tag, drv_status_name(code),
                 drv_status_name(expect_entry.exp_status));
          drv_errors++;
        end
      end
    end else begin
      $error("completion entry %0d has unknown kind %0d", drv_cpl_head, kind);
      drv_errors++;
    end
    drv_cpl_head = (drv_cpl_head + 1) % drv_cpl_entries;
  end
  u_axil.axil_write(REG_CPL_HEAD, drv_cpl_head);
endtask

// Background monitor: poll on the interrupt or every drv_poll_cycles
task automatic drv_cpl_monitor();
  int unsigned waited;
  drv_monitor_on = 1;
  while (drv_monitor_on) begin
    repeat (drv_min_gap) @(posedge clk);
    waited = drv_min_gap;
    while (!irq && waited < drv_poll_cycles) begin
      @(posedge clk);
      waited++;
    end
    drv_cpl_poll();
  end
endtask

// Wait until every submitted command has its DONE; returns 0 on time-out
task automatic drv_wait_done(input int unsigned timeout_cycles, output bit ok);
  int unsigned waited;
  waited = 0;
  while (drv_expect.size() != 0 && waited < timeout_cycles) begin
    @(posedge clk);
    waited++;
  end
  ok = (drv_expect.size() == 0);
  if (!ok) begin
    $error("%0d commands not retired after %0d cycles (next ctx=%0d tag=%0d)", drv_expect.size(),
           timeout_cycles, drv_expect[0].ctx, drv_expect[0].tag);
    drv_errors++;
  end
endtask
