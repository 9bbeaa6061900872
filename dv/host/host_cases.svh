// Host test cases

int unsigned failures = 0;
int unsigned checks = 0;
string test_case;
int unsigned next_tag = 100;

task automatic check(input bit ok, input string what);
  checks++;
  if (!ok) begin
    failures++;
    $display("  FAIL %s", what);
  end else begin
    $display("  ok   %s", what);
  end
endtask

task automatic reset_all(input bit with_memory);
  @(posedge clk);
  rst_n <= 1'b0;
  if (with_memory) mem_rst_n <= 1'b0;
  repeat (6) @(posedge clk);
  rst_n <= 1'b1;
  mem_rst_n <= 1'b1;
endtask

function automatic longint unsigned dpb_of(int ctx);
  return 64'h40_0000_0000 + longint'(ctx) * 64'h1000_0000;
endfunction

function automatic longint unsigned ibuf_of(int ctx);
  return 64'h80_0000_0000 + longint'(ctx) * 64'h1000_0000;
endfunction

// Commands that reach the front end
task automatic h_open(input int ctx, input int exp_status = ST_OK);
  fe_job_t job_info;
  job_info.kind = JOB_OPEN;
  job_info.ctx = ctx;
  job_info.tag = next_tag;
  job_info.length = 0;
  job_info.slots = 18;
  job_info.slot_bytes = 32'h60_0000;
  job_info.addr = 0;
  fe_expect.push_back(job_info);
  cmd_open(ctx, dpb_of(ctx), 18, 32'h60_0000, ibuf_of(ctx), 48 << 20, next_tag, exp_status);
  next_tag++;
endtask

task automatic h_decode(input int ctx, input int len, input int exp_status = -1);
  fe_job_t job_info;
  longint unsigned addr;
  addr = BS_BASE + longint'(next_tag) * 64'h1_0000 + longint'($urandom % 4096);
  for (int i = 0; i < len; i++) u_axi_mem.mem_write8(addr + longint'(i), 8'($urandom));
  job_info.kind = JOB_DECODE;
  job_info.ctx = ctx;
  job_info.tag = next_tag;
  job_info.length = len;
  job_info.slots = 0;
  job_info.slot_bytes = 0;
  job_info.addr = addr;
  fe_expect.push_back(job_info);
  cmd_decode(ctx, addr, len, next_tag, exp_status);
  next_tag++;
endtask

task automatic h_simple(input int kind, input int ctx, input int exp_status = -1);
  fe_job_t job_info;
  job_info.kind = kind;
  job_info.ctx = ctx;
  job_info.tag = next_tag;
  job_info.length = 0;
  job_info.slots = 0;
  job_info.slot_bytes = 0;
  job_info.addr = 0;
  fe_expect.push_back(job_info);
  if (kind == JOB_FLUSH) cmd_flush(ctx, next_tag, exp_status);
  else cmd_close(ctx, next_tag, exp_status);
  next_tag++;
endtask

// A command the host must refuse
task automatic h_bad(input logic [7:0] opcode, input logic [7:0] ctx, input logic [63:0] addr0,
                     input logic [63:0] addr1, input logic [31:0] len0, input logic [31:0] len1,
                     input logic [31:0] len2);
  drv_submit(opcode, ctx, next_tag, addr0, addr1, len0, len1, len2, ST_BAD_COMMAND);
  next_tag++;
endtask

function automatic int pick_len();
  case ($urandom % 6)
    0: return 0;
    1: return 1 + $urandom % 31;
    2: return 32 + $urandom % 64;
    default: return $urandom % 3000;
  endcase
endfunction

// Random mix over a few contexts
task automatic random_commands(input int count, input int contexts);
  int ctx;
  for (int i = 0; i < count; i++) begin
    ctx = $urandom % contexts;
    case ($urandom % 8)
      0: h_simple(JOB_FLUSH, ctx);
      default: h_decode(ctx, pick_len());
    endcase
  end
endtask

task automatic wait_done(input string phase, input int unsigned cycles);
  bit ok;
  drv_wait_done(cycles, ok);
  repeat (400) @(posedge clk);
  check(ok, {phase, ": every command retired"});
endtask

task automatic check_common(input string phase);
  bit same;
  check(fe_errors == 0, $sformatf("%s: job beats and bytes as commanded (%0d errors)", phase,
                                  fe_errors));
  check(drv_errors == 0, $sformatf("%s: DONE entries once each, in command order (%0d errors)",
                                   phase, drv_errors));
  check(fe_expect.size() == 0, $sformatf("%s: every good command reached the front end", phase));
  same = (drv_pics.size() == fe_pics_sent.size());
  if (same) begin
    foreach (drv_pics[i]) begin
      if (drv_pics[i].ctx != fe_pics_sent[i].ctx || drv_pics[i].tag != fe_pics_sent[i].tag ||
          drv_pics[i].poc != fe_pics_sent[i].poc || drv_pics[i].slot != fe_pics_sent[i].slot)
        same = 0;
    end
  end
  check(same, $sformatf("%s: PIC entries written in the order given (%0d of %0d)", phase,
                        drv_pics.size(), fe_pics_sent.size()));
  check(fe_pic_done_count == fe_pics_sent.size(), $sformatf(
        "%s: one pic_done per PIC entry (%0d)", phase, fe_pic_done_count));
  check(u_axi_mem.protocol_errors == 0, {phase, ": AXI bursts well formed"});
endtask

task automatic read_reg(input logic [AXIL_ADDR_W-1:0] offset, output logic [31:0] value);
  u_axil.axil_read(offset, value);
endtask

task automatic wait_idle(input string phase, input int unsigned cycles);
  logic [31:0] status;
  int unsigned waited;
  waited = 0;
  read_reg(REG_STATUS, status);
  while (!status[STATUS_IDLE_BIT] && waited < cycles) begin
    repeat (50) @(posedge clk);
    waited += 50;
    read_reg(REG_STATUS, status);
  end
  check(status[STATUS_IDLE_BIT], {phase, ": STATUS reports idle"});
endtask

// Fatal path shared by the two error cases
task automatic fatal_case(input string phase, input fatal_e cause);
  logic [31:0] value;
  int unsigned waited;
  waited = 0;
  read_reg(REG_STATUS, value);
  while (!value[STATUS_FATAL_BIT] && waited < 200000) begin
    repeat (100) @(posedge clk);
    waited += 100;
    read_reg(REG_STATUS, value);
  end
  check(value[STATUS_FATAL_BIT], {phase, ": STATUS reports fatal"});
  check(irq, {phase, ": irq raised"});
  read_reg(REG_FATAL_INFO, value);
  check(value == 32'(cause), $sformatf("%s: FATAL_INFO cause %0d (read %0d)", phase, cause, value));
  read_reg(REG_IRQ_STATUS, value);
  check(value[IRQ_FATAL_BIT], {phase, ": fatal interrupt pending"});
  wait_idle(phase, 200000);
  read_reg(REG_IRQ_STATUS, value);
  check(value[IRQ_IDLE_BIT], {phase, ": idle interrupt status set after the drain"});
endtask

// Write a DECODE of no bytes into the command ring without moving CMD_TAIL
task automatic ring_decode_empty(input int ctx);
  longint unsigned entry;
  fe_expect.push_back('{JOB_DECODE, ctx, longint'(next_tag), 0, 0, 0, BS_BASE});
  drv_expect.push_back('{ctx, longint'(next_tag), int'(OP_DECODE), -1});
  entry = drv_cmd_base + longint'(drv_cmd_tail) * 64;
  u_axi_mem.mem_fill(entry, 64, 8'h00);
  u_axi_mem.mem_write8(entry + 0, OP_DECODE);
  u_axi_mem.mem_write8(entry + 1, 8'(ctx));
  u_axi_mem.mem_write32(entry + 4, next_tag);
  u_axi_mem.mem_write64(entry + 8, BS_BASE);
  drv_cmd_tail = (drv_cmd_tail + 1) % drv_cmd_entries;
  next_tag++;
endtask

// Poll STATUS until the given bits are all set; returns 0 on time-out
task automatic wait_status(input logic [31:0] bits, input int unsigned cycles, output bit ok);
  logic [31:0] status;
  int unsigned waited;
  waited = 0;
  read_reg(REG_STATUS, status);
  while ((status & bits) != bits && waited < cycles) begin
    repeat (10) @(posedge clk);
    waited += 10;
    read_reg(REG_STATUS, status);
  end
  ok = ((status & bits) == bits);
endtask

// Count the cycles that follow a wait of a command read for ntv_mem and in which the block has
// stopped fetching (enable cleared or fatal status), and how many of those reads stay offered.
// Sample at the falling edge, where every signal of the cycle has settled.
int unsigned stop_waits = 0;
int unsigned stop_holds = 0;
bit cmd_waiting = 1'b0;

always @(negedge clk) begin
  if (rst_n && cmd_waiting && !u_dut.run) begin
    stop_waits++;
    if (rd_port[RD_HOST_CMD].req_valid) stop_holds++;
  end
  cmd_waiting = rst_n && u_dut.run && rd_port[RD_HOST_CMD].req_valid &&
      !rd_port[RD_HOST_CMD].req_ready;
end

// True while the stand-in front end holds the result of a tag
function automatic bit fe_waiting(input longint tag);
  foreach (fe_pending[i]) begin
    if (fe_pending[i].tag == tag) return 1;
  end
  return 0;
endfunction

// Every reference read (or pixel write) of a DECODE of context 1 is answered SLVERR, the last one
// well after the fence has begun. A DECODE of context 1 written during the fence must run and end
// OK with its picture, after exactly one fence.
task automatic bus_error_last(input string phase, input bit writes);
  longint failing_tag;
  longint later_tag;
  int unsigned issued;
  int unsigned responses;
  int unsigned errors;
  int unsigned later_pics;
  longint unsigned first_start;
  longint unsigned first_end;
  bit fenced_at_submit;
  drv_init(CMD_BASE, 32, CPL_BASE, 32);
  u_axi_mem.lat_min = 1;
  u_axi_mem.lat_max = 20;
  if (writes) u_axi_mem.b_delay[WR_DBF_PIXEL] = 400 + $urandom % 301;
  else u_axi_mem.r_delay[RD_REFC] = 400 + $urandom % 301;
  fe_conceal_pct = 0;
  fork
    drv_cpl_monitor();
  join_none
  h_open(1);
  h_open(2);
  while (drv_dones.size() < 2) @(posedge clk);

  // Stream the failing DECODE, and hold its result as a running picture would
  fe_hold[1] = 1'b1;
  failing_tag = next_tag;
  h_decode(1, 700, ST_BUS_ERROR);
  h_decode(2, 900, ST_OK);
  while (!fe_waiting(failing_tag)) @(posedge clk);

  // Issue the job's back-end traffic into a failing region until the fence begins
  back_ctx = ctx_t'(1);
  back_job = fe_job_of[failing_tag];
  u_axi_mem.err_range_en = 1;
  u_axi_mem.err_lo = dpb_of(1);
  u_axi_mem.err_hi = dpb_of(1) + 64'hF_FFFF;
  u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
  u_axi_mem.err_range_read_ids = writes ? '0 : 16'(1 << RD_REFC);
  u_axi_mem.err_range_write_ids = writes ? 16'(1 << WR_DBF_PIXEL) : '0;
  issued = 0;
  while (issued < 16 && !ctxrst.req) begin
    if (writes) pixel_write(addr_t'(dpb_of(1) + longint'(issued) * 64));
    else ref_read(addr_t'(dpb_of(1) + longint'(issued) * 64));
    issued++;
    repeat (16) @(posedge clk);
  end
  $display("  %0d %s issued for tag %0d", issued, writes ? "pixel writes" : "reference reads",
           failing_tag);

  // Write the next DECODE of context 1 once the first error response is in
  while ((writes ? pixel_errors : ref_errors) == 0) @(posedge clk);
  later_tag = next_tag;
  fe_pics_of[later_tag] = 1;
  h_decode(1, 500, ST_OK);
  fenced_at_submit = ctxrst.req && (ctxrst.ctx == ctx_t'(1));
  h_decode(2, 300, ST_OK);

  // Release the held result once the fence has dropped it
  while (fe_fence_count == 0) @(posedge clk);
  first_start = fe_fence_start;
  while (ctxrst.req) @(posedge clk);
  first_end = $time;
  fe_hold[1] = 1'b0;
  $display("  fence of context 1 from time %0d to %0d, last response at %0d", first_start,
           first_end, back_last_response);

  wait_done(phase, 400000);
  responses = writes ? pixel_responses : ref_responses;
  errors = writes ? pixel_errors : ref_errors;
  later_pics = 0;
  foreach (drv_pics[i]) begin
    if (drv_pics[i].ctx == 1 && drv_pics[i].tag == later_tag) later_pics++;
  end
  check(responses == issued && errors == issued, $sformatf(
        "%s: all %0d transactions answered SLVERR (%0d responses, %0d errors)", phase, issued,
        responses, errors));
  check(back_last_response > first_start && back_last_response < first_end, $sformatf(
        "%s: the fence waited for the last response", phase));
  check(fenced_at_submit, $sformatf("%s: tag %0d written while the fence waited", phase, later_tag));
  check(fe_fence_count == 1 && fe_fence_ctx == 1, $sformatf(
        "%s: one fence, on context 1 (%0d)", phase, fe_fence_count));
  check(later_pics == 1, $sformatf("%s: tag %0d output its picture (%0d PIC entries)", phase,
                                 later_tag, later_pics));

  // Close both contexts
  u_axi_mem.err_range_en = 0;
  h_simple(JOB_CLOSE, 1, ST_OK);
  h_simple(JOB_CLOSE, 2, ST_OK);
  wait_done({phase, " close"}, 100000);
  check_common(phase);
endtask

initial begin
  int unsigned run_seed;
  logic [31:0] value;
  run_seed = 0;
  void'($value$plusargs("verilator+seed+%d", run_seed));
  void'($urandom(run_seed + 1));
  if (!$value$plusargs("CASE=%s", test_case)) test_case = "basic";
  $display("tb_host: case %s", test_case);
  drv_verbose = $test$plusargs("VERBOSE");
  reset_all(1);

  case (test_case)
    "basic": begin
      $display("  open four contexts, random DECODE and FLUSH, then CLOSE");
      drv_init(CMD_BASE, 16, CPL_BASE, 32);
      u_axi_mem.interleave_pct = 30;
      fork
        drv_cpl_monitor();
      join_none
      for (int ctx = 0; ctx < 4; ctx++) h_open(ctx);
      random_commands(60, 4);
      for (int ctx = 0; ctx < 4; ctx++) h_simple(JOB_CLOSE, ctx, ST_OK);
      wait_done("basic", 400000);
      check_common("basic");
      check(fe_bytes_seen > 20000, $sformatf("basic: %0d stream bytes", fe_bytes_seen));
      read_reg(REG_CMD_HEAD, value);
      check(value == 32'(drv_cmd_tail), "basic: CMD_HEAD caught up with CMD_TAIL");
    end

    "bad": begin
      $display("  BAD_COMMAND for each refused field, between good commands");
      drv_init(CMD_BASE, 8, CPL_BASE, 16);
      fork
        drv_cpl_monitor();
      join_none
      h_bad(8'd9, 8'd0, 0, 0, 0, 0, 0);
      h_decode(1, 100, ST_BAD_COMMAND);
      void'(fe_expect.pop_back());
      h_open(1);
      h_bad(OP_OPEN, 8'd1, dpb_of(1), ibuf_of(1), 18, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd16, dpb_of(2), ibuf_of(2), 18, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2), ibuf_of(2), 2, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2), ibuf_of(2), 33, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2), ibuf_of(2), 18, 32'h60_0020, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2), ibuf_of(2), 18, 0, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2) + 8, ibuf_of(2), 18, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2), ibuf_of(2) + 32, 18, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd2, dpb_of(2), ibuf_of(2), 18, 32'h60_0000, 32'h4_FFC0);
      h_bad(OP_OPEN, 8'd2, 64'h1_0000_0000_0000, ibuf_of(2), 18, 32'h60_0000, 48 << 20);
      h_bad(OP_OPEN, 8'd2, 64'hFF_FFFF_0000, ibuf_of(2), 18, 32'h60_0000, 48 << 20);
      h_bad(OP_FLUSH, 8'd3, 0, 0, 0, 0, 0);
      h_bad(OP_CLOSE, 8'd3, 0, 0, 0, 0, 0);
      h_bad(OP_DECODE, 8'd1, 64'h100_0000_0000, 0, 64, 0, 0);
      h_decode(1, 500);
      h_simple(JOB_CLOSE, 1, ST_OK);
      h_bad(OP_DECODE, 8'd1, BS_BASE, 0, 64, 0, 0);
      h_open(1);
      h_decode(1, 70);
      h_simple(JOB_CLOSE, 1, ST_OK);
      wait_done("bad", 200000);
      check_common("bad");
      check(fe_jobs_seen == 6, $sformatf("bad: only good commands reached the front end (%0d)",
                                         fe_jobs_seen));
    end

    "cpl_full": begin
      $display("  four-entry completion ring read slowly: the writer stalls and drops nothing");
      drv_init(CMD_BASE, 64, CPL_BASE, 4);
      u_axil.axil_write(REG_IRQ_ENABLE, 0);
      drv_poll_cycles = 4000;
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      random_commands(40, 1);
      wait_done("cpl_full", 2000000);
      check_common("cpl_full");
    end

    "small_rings": begin
      $display("  two-entry rings, context 15 and an all-ones tag");
      drv_init(CMD_BASE, 2, CPL_BASE, 2);
      fork
        drv_cpl_monitor();
      join_none
      h_open(15);
      for (int i = 0; i < 8; i++) h_decode(15, pick_len());
      next_tag = 32'hFFFF_FFFF;
      h_simple(JOB_FLUSH, 15, ST_OK);
      h_simple(JOB_CLOSE, 15, ST_OK);
      wait_done("small_rings", 400000);
      check_common("small_rings");
      check(drv_dones.size() == 11 && drv_dones[9].tag == 64'hFFFF_FFFF,
            "small_rings: eleven DONE entries, the FLUSH with tag 0xFFFFFFFF");
    end

    "regs": begin
      $display("  register access rules");
      read_reg(REG_ID, value);
      check(value == ID_VALUE && u_axil.last_resp == AXI_RESP_OKAY, "regs: ID");
      read_reg(REG_VERSION, value);
      check(value == VERSION_VALUE, "regs: VERSION");
      read_reg(REG_STATUS, value);
      check(value == 32'h1, "regs: idle and no fatal after reset");
      begin
        logic [AXIL_ADDR_W-1:0] zero_regs[$];
        bit all_zero;
        zero_regs = '{REG_CTRL, REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE, REG_CMD_TAIL,
                      REG_CMD_HEAD, REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE,
                      REG_CPL_TAIL, REG_CPL_HEAD, REG_IRQ_ENABLE, REG_FATAL_INFO};
        all_zero = 1;
        foreach (zero_regs[i]) begin
          read_reg(zero_regs[i], value);
          if (value != 0) all_zero = 0;
        end
        check(all_zero, "regs: reset values are zero");
      end
      read_reg(REG_IRQ_STATUS, value);
      check(value == (1 << IRQ_IDLE_BIT), "regs: IRQ_STATUS.IDLE set by the rise of idle after reset");
      u_axil.axil_write(REG_IRQ_ENABLE, 32'h7, 4'b0000);
      read_reg(REG_IRQ_ENABLE, value);
      check(value == 0, "regs: write with no strobes changes nothing");
      u_axil.axil_write(REG_CPL_BASE_LO, 32'hAABB_CCC0, 4'b0010);
      read_reg(REG_CPL_BASE_LO, value);
      check(value == 32'h0000_CC00, "regs: only strobed bytes are written");
      u_axil.axil_write(REG_CPL_BASE_LO, 32'h0, 4'b1111);
      read_reg(12'h0F0, value);
      check(value == 0 && u_axil.last_resp == AXI_RESP_SLVERR, "regs: unmapped read is SLVERR with zero");
      u_axil.axil_write(12'h0F0, 32'h1234);
      check(u_axil.last_resp == AXI_RESP_SLVERR, "regs: unmapped write is SLVERR");
      u_axil.axil_write(REG_ID, 32'h0);
      read_reg(REG_ID, value);
      check(value == ID_VALUE && u_axil.last_resp == AXI_RESP_OKAY, "regs: write to ID ignored");
      u_axil.axil_write(REG_CMD_SIZE, 32'd48);
      read_reg(REG_CMD_SIZE, value);
      check(value == 0, "regs: CMD_SIZE 48 ignored");
      u_axil.axil_write(REG_CMD_SIZE, 32'd131072);
      read_reg(REG_CMD_SIZE, value);
      check(value == 0, "regs: CMD_SIZE 131072 ignored");
      u_axil.axil_write(REG_CMD_SIZE, 32'd65536);
      read_reg(REG_CMD_SIZE, value);
      check(value == 65536, "regs: CMD_SIZE 65536 taken");
      u_axil.axil_write(REG_CMD_BASE_LO, 32'h1234_5678);
      read_reg(REG_CMD_BASE_LO, value);
      check(value == 32'h1234_5640, "regs: CMD_BASE_LO keeps bits 31:6");
      u_axil.axil_write(REG_CMD_BASE_HI, 32'hFFFF_FFFF);
      read_reg(REG_CMD_BASE_HI, value);
      check(value == 32'hFF, "regs: CMD_BASE_HI keeps bits 7:0");
      u_axil.axil_write(REG_CPL_SIZE, 32'd8);
      u_axil.axil_write(REG_CPL_HEAD, 32'd9);
      read_reg(REG_CPL_HEAD, value);
      check(value == 0, "regs: CPL_HEAD beyond the ring ignored");
      u_axil.axil_write(REG_CPL_HEAD, 32'd5);
      read_reg(REG_CPL_HEAD, value);
      check(value == 5, "regs: CPL_HEAD taken");
      u_axil.axil_write(REG_CMD_HEAD, 32'd3);
      read_reg(REG_CMD_HEAD, value);
      check(value == 0, "regs: CMD_HEAD is read-only");
      u_axil.axil_write(REG_IRQ_STATUS, 32'h7);
      read_reg(REG_IRQ_STATUS, value);
      check(value == 0, "regs: interrupt status cleared by writing ones");
      u_axil.axil_write(REG_CTRL, 32'h1);
      u_axil.axil_write(REG_CMD_SIZE, 32'd16);
      read_reg(REG_CMD_SIZE, value);
      check(value == 65536, "regs: CMD_SIZE ignored while enabled");
      u_axil.axil_write(REG_CTRL, 32'h0);
      repeat (20) @(posedge clk);
      read_reg(REG_IRQ_STATUS, value);
      check(value[IRQ_IDLE_BIT], "regs: idle interrupt status after the enable is cleared");
      u_axil.axil_write(REG_IRQ_ENABLE, 1 << IRQ_IDLE_BIT);
      repeat (3) @(posedge clk);
      check(irq == 1'b1, "regs: irq follows status and enable");
      u_axil.axil_write(REG_IRQ_STATUS, 1 << IRQ_IDLE_BIT);
      repeat (3) @(posedge clk);
      check(irq == 1'b0, "regs: irq drops after the clear");

      // Access in the first cycle after reset, then a command
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      fork
        u_axil.axil_read(REG_ID, value);
        begin
          @(posedge clk);
          rst_n <= 1'b1;
          @(negedge clk);
          check(arvalid && !arready, "regs: read offered in the first cycle, not taken in reset");
        end
      join
      check(value == ID_VALUE, "regs: read offered in the first cycle after reset");
      drv_init(CMD_BASE, 8, CPL_BASE, 8);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      h_decode(0, 77);
      wait_done("regs", 100000);
      check_common("regs");
    end

    "bus_error": begin
      $display("  DECERR on one DECODE: BUS_ERROR, context fence, later jobs ABORTED");
      drv_init(CMD_BASE, 32, CPL_BASE, 32);
      fe_delay_max = 3000;
      fe_conceal_pct = 0;
      fork
        drv_cpl_monitor();
      join_none
      h_open(3);
      h_open(4);
      while (drv_dones.size() < 2) @(posedge clk);
      fe_hold[3] = 1'b1;
      h_decode(3, 300, ST_ABORTED);
      h_decode(4, 900, ST_OK);
      u_axi_mem.err_range_en = 1;
      u_axi_mem.err_lo = BS_BASE + longint'(next_tag) * 64'h1_0000;
      u_axi_mem.err_hi = u_axi_mem.err_lo + 64'hFFFF;
      u_axi_mem.err_range_resp = AXI_RESP_DECERR;
      fe_skip_tag = next_tag;
      h_decode(3, 2000, ST_BUS_ERROR);
      h_decode(3, 400, ST_OK);
      h_decode(4, 400, ST_OK);
      fork
        begin
          while (fe_fence_count == 0) @(posedge clk);
          while (ctxrst.req) @(posedge clk);
          fe_hold[3] = 1'b0;
        end
      join_none
      wait_done("bus_error", 400000);
      check(fe_fence_count == 1 && fe_fence_ctx == 3, $sformatf(
            "bus_error: one context fence, on context 3 (%0d)", fe_fence_count));
      h_decode(3, 100, ST_OK);
      h_simple(JOB_CLOSE, 3, ST_OK);
      h_simple(JOB_CLOSE, 4, ST_OK);
      wait_done("bus_error after fence", 100000);
      check(drv_errors == 0 && fe_errors == 0, "bus_error: order and statuses as expected");
      check(fe_expect.size() == 0, "bus_error: every good command reached the front end");
    end

    "bus_error_late": begin
      longint unsigned last_burst;
      $display("  error on the last burst of a DECODE whose result comes at once");
      drv_init(CMD_BASE, 16, CPL_BASE, 16);
      fe_delay_max = 0;
      fe_ready_pct = 100;
      fe_conceal_pct = 0;
      fork
        drv_cpl_monitor();
      join_none
      h_open(6);
      for (int i = 0; i < 6; i++) begin
        last_burst = BS_BASE + longint'(next_tag) * 64'h1_0000 + 64'h0FC0;
        u_axi_mem.err_range_en = 1;
        u_axi_mem.err_lo = last_burst;
        u_axi_mem.err_hi = last_burst + 63;
        u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
        fe_skip_tag = next_tag;
        fe_expect.push_back('{JOB_DECODE, 6, longint'(next_tag), 4096, 0, 0,
                              BS_BASE + longint'(next_tag) * 64'h1_0000});
        cmd_decode(6, BS_BASE + longint'(next_tag) * 64'h1_0000, 4096, next_tag, ST_BUS_ERROR);
        next_tag++;
        wait_done("bus_error_late", 100000);
        u_axi_mem.err_range_en = 0;
      end
      h_simple(JOB_CLOSE, 6, ST_OK);
      wait_done("bus_error_late close", 100000);
      check(fe_fence_count == 6, $sformatf("bus_error_late: six fences (%0d)", fe_fence_count));
      check(drv_errors == 0 && fe_errors == 0, "bus_error_late: every DECODE ended BUS_ERROR");
    end

    "bus_error_last_read": begin
      $display("  SLVERR on the last outstanding reference read of a fenced context");
      bus_error_last("bus_error_last_read", 1'b0);
    end

    "bus_error_last_write": begin
      $display("  SLVERR on the last outstanding pixel write of a fenced context");
      bus_error_last("bus_error_last_write", 1'b1);
    end

    "fatal_guard": begin
      $display("  a pixel write outside every DPB is dropped and makes the block fatal");
      drv_init(CMD_BASE, 16, CPL_BASE, 16);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      h_decode(0, 300);
      repeat (3000) @(posedge clk);
      u_mem.u_mem_check.guard_expected = 1;
      pixel_write(addr_t'(dpb_of(0) + 64'd18 * 64'h60_0000));
      fatal_case("fatal_guard", FATAL_WRITE_GUARD);
      drv_monitor_on = 0;
      check(pixel_responses == 1 && pixel_errors == 1, "fatal_guard: the stray write got an error response");
      check(u_axi_mem.mem_read8(dpb_of(0) + 64'd18 * 64'h60_0000) == 8'h00,
            "fatal_guard: the stray write never reached memory");
    end

    "fatal_cmd": begin
      $display("  read error on a command entry");
      drv_init(CMD_BASE, 16, CPL_BASE, 16);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      h_decode(0, 200);
      repeat (2000) @(posedge clk);
      u_axi_mem.err_range_en = 1;
      u_axi_mem.err_lo = CMD_BASE + 64 * 2;
      u_axi_mem.err_hi = CMD_BASE + 64 * 2 + 63;
      u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
      // Queue a good entry behind the failing one, so both reads can be outstanding together
      h_decode(0, 200);
      h_decode(0, 200);
      fatal_case("fatal_cmd", FATAL_CMD_READ);
      drv_monitor_on = 0;
      check(drv_dones.size() == 2, $sformatf("fatal_cmd: the two earlier commands retired (%0d)",
                                             drv_dones.size()));
      read_reg(REG_CMD_HEAD, value);
      check(value == 32'd2, $sformatf("fatal_cmd: CMD_HEAD stays on the failing entry (%0d)", value));
    end

    "fatal_cpl": begin
      $display("  write error on a completion entry");
      drv_init(CMD_BASE, 16, CPL_BASE, 16);
      fork
        drv_cpl_monitor();
      join_none
      u_axi_mem.err_range_en = 1;
      u_axi_mem.err_lo = CPL_BASE + 64 * 2;
      u_axi_mem.err_hi = CPL_BASE + 64 * 2 + 63;
      u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
      h_open(0);
      random_commands(10, 1);
      fatal_case("fatal_cpl", FATAL_CPL_WRITE);
      drv_monitor_on = 0;
      fe_expect.delete();
    end

    "drain": begin
      $display("  clear the enable in mid-traffic, drain, resume, then reset twice");
      drv_init(CMD_BASE, 64, CPL_BASE, 64);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      h_open(1);
      random_commands(20, 2);
      repeat (3000) @(posedge clk);
      u_axil.axil_write(REG_CTRL, 0);
      wait_idle("drain", 400000);
      check(u_mem.memstat.idle && u_axi_mem.rd_outstanding == 0 && u_axi_mem.wr_outstanding == 0,
            "drain: nothing outstanding on the bus");
      u_axil.axil_write(REG_CTRL, 1);
      wait_done("drain", 400000);
      check_common("drain");

      // Drain, then reset the block alone and send a command at once
      u_axil.axil_write(REG_CTRL, 0);
      wait_idle("drain before reset", 100000);
      drv_monitor_on = 0;
      repeat (2 * drv_poll_cycles) @(posedge clk);
      reset_all(0);
      drv_monitor_on = 1;
      fe_pics_sent.delete();
      drv_pics.delete();
      fe_pic_done_count = 0;
      drv_init(CMD_BASE, 16, CPL_BASE, 16);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      h_open(1);
      h_open(2);
      random_commands(10, 3);
      wait_done("after reset", 200000);
      check_common("after reset");
    end

    "reset_mid": begin
      $display("  reset together with the memory model in mid-traffic");
      drv_init(CMD_BASE, 64, CPL_BASE, 64);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      random_commands(20, 1);
      repeat (5000) @(posedge clk);
      drv_monitor_on = 0;
      repeat (2 * drv_poll_cycles) @(posedge clk);
      reset_all(1);
      drv_expect.delete();
      fe_expect.delete();
      fe_pending.delete();
      fe_pics_sent.delete();
      drv_pics.delete();
      fe_pic_done_count = 0;
      drv_monitor_on = 1;
      drv_init(CMD_BASE, 16, CPL_BASE, 16);
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      random_commands(10, 1);
      wait_done("reset_mid", 200000);
      check_common("reset_mid");
    end

    "regs_locked": begin
      $display("  ring placement writes while enabled, illegal sizes and indices");
      u_axil.axil_write(REG_CMD_BASE_LO, 32'h0010_0000);
      u_axil.axil_write(REG_CMD_BASE_HI, 32'h0);
      u_axil.axil_write(REG_CMD_SIZE, 32'd16);
      u_axil.axil_write(REG_CPL_BASE_LO, 32'h0020_0000);
      u_axil.axil_write(REG_CPL_BASE_HI, 32'h0);
      u_axil.axil_write(REG_CPL_SIZE, 32'd16);

      // Size writes that are not powers of two from 2 to 65536 are ignored
      u_axil.axil_write(REG_CPL_SIZE, 32'd3);
      read_reg(REG_CPL_SIZE, value);
      check(value == 16, "regs_locked: CPL_SIZE 3 ignored");
      u_axil.axil_write(REG_CPL_SIZE, 32'd1);
      read_reg(REG_CPL_SIZE, value);
      check(value == 16, "regs_locked: CPL_SIZE 1 ignored");

      // Indices at or beyond the ring size are ignored
      u_axil.axil_write(REG_CMD_TAIL, 32'd16);
      read_reg(REG_CMD_TAIL, value);
      check(value == 0, "regs_locked: CMD_TAIL 16 on a 16-entry ring ignored");
      u_axil.axil_write(REG_CPL_HEAD, 32'd16);
      read_reg(REG_CPL_HEAD, value);
      check(value == 0, "regs_locked: CPL_HEAD 16 on a 16-entry ring ignored");

      // Placement writes while enabled are ignored
      u_axil.axil_write(REG_CTRL, 32'h1);
      u_axil.axil_write(REG_CMD_BASE_LO, 32'h0030_0000);
      read_reg(REG_CMD_BASE_LO, value);
      check(value == 32'h0010_0000, "regs_locked: CMD_BASE_LO ignored while enabled");
      u_axil.axil_write(REG_CMD_BASE_HI, 32'h5);
      read_reg(REG_CMD_BASE_HI, value);
      check(value == 0, "regs_locked: CMD_BASE_HI ignored while enabled");
      u_axil.axil_write(REG_CPL_BASE_LO, 32'h0040_0000);
      read_reg(REG_CPL_BASE_LO, value);
      check(value == 32'h0020_0000, "regs_locked: CPL_BASE_LO ignored while enabled");
      u_axil.axil_write(REG_CPL_BASE_HI, 32'h6);
      read_reg(REG_CPL_BASE_HI, value);
      check(value == 0, "regs_locked: CPL_BASE_HI ignored while enabled");
      u_axil.axil_write(REG_CPL_SIZE, 32'd8);
      read_reg(REG_CPL_SIZE, value);
      check(value == 16, "regs_locked: CPL_SIZE ignored while enabled");
      read_reg(REG_CTRL, value);
      check(value == 1, "regs_locked: CTRL reads back the enable");

      u_axil.axil_write(REG_CTRL, 32'h0);
      repeat (20) @(posedge clk);
      read_reg(REG_STATUS, value);
      check(value == 32'h1, "regs_locked: idle and no fatal after the enable is cleared");
    end

    "enable_wait": begin
      int unsigned start_index;
      int unsigned retired;
      int unsigned bad_drains;
      int unsigned bad_resumes;
      bit ok;
      $display("  clear the enable 0 to 130 cycles after CMD_TAIL moves past four DECODE commands");
      drv_init(CMD_BASE, 64, CPL_BASE, 64);
      u_axi_mem.lat_min = 40;
      u_axi_mem.lat_max = 40;
      fe_delay_max = 0;
      drv_poll_cycles = 100;
      fork
        drv_cpl_monitor();
      join_none
      h_open(0);
      wait_done("enable_wait open", 100000);
      bad_drains = 0;
      bad_resumes = 0;
      for (int delay = 0; delay <= 130; delay++) begin
        start_index = drv_cmd_tail;
        retired = drv_dones.size();
        for (int i = 0; i < 4; i++) ring_decode_empty(0);
        u_axil.axil_write(REG_CMD_TAIL, drv_cmd_tail);
        repeat (delay) @(posedge clk);
        u_axil.axil_write(REG_CTRL, 32'h0);

        // The drain retires exactly the commands before CMD_HEAD
        wait_status(1 << STATUS_IDLE_BIT, 100000, ok);
        repeat (2 * drv_poll_cycles) @(posedge clk);
        read_reg(REG_CMD_HEAD, value);
        if (!ok || drv_dones.size() - retired != (value + 64 - start_index) % 64) begin
          $display("  drain at delay %0d: idle %0d, CMD_HEAD %0d from %0d, %0d DONE entries", delay,
                   ok, value, start_index, drv_dones.size() - retired);
          bad_drains++;
        end

        // Resume and retire the rest
        u_axil.axil_write(REG_CTRL, 32'h1);
        drv_wait_done(100000, ok);
        if (!ok) bad_resumes++;
      end
      $display("  %0d cycles met a waiting command read as the enable fell", stop_waits);
      check(stop_waits > 0, "enable_wait: the enable fell while a command read waited for its grant");
      check(stop_holds == stop_waits, $sformatf(
            "enable_wait: every waiting command read stayed offered (%0d of %0d)", stop_holds,
            stop_waits));
      check(bad_drains == 0, "enable_wait: each drain retired exactly the commands before CMD_HEAD");
      check(bad_resumes == 0, "enable_wait: the rest retired after the enable was set again");
      check_common("enable_wait");
    end

    "fatal_wait": begin
      int unsigned bad_stops;
      bit ok;
      $display("  set the fatal status 0 to 130 cycles after CMD_TAIL moves past four commands");
      u_mem.u_mem_check.guard_expected = 1;
      u_axi_mem.lat_min = 40;
      u_axi_mem.lat_max = 40;
      bad_stops = 0;
      for (int delay = 0; delay <= 130; delay++) begin
        reset_all(0);
        drv_init(CMD_BASE, 64, CPL_BASE, 64);

        // Four refused commands, which never reach the front end
        for (int i = 0; i < 4; i++) begin
          u_axi_mem.mem_fill(CMD_BASE + longint'(i) * 64, 64, 8'h00);
          u_axi_mem.mem_write8(CMD_BASE + longint'(i) * 64, 8'd9);
        end
        u_axil.axil_write(REG_CMD_TAIL, 32'd4);
        repeat (delay) @(posedge clk);

        // Context 0 is not open, so the write guard drops this write and sets the fatal status
        pixel_write(addr_t'(dpb_of(0)));
        wait_status((1 << STATUS_IDLE_BIT) | (1 << STATUS_FATAL_BIT), 100000, ok);
        if (!ok) begin
          $display("  fatal at delay %0d: no fatal idle state", delay);
          bad_stops++;
        end
      end
      $display("  %0d cycles met a waiting command read as the fatal status was set", stop_waits);
      check(stop_waits > 0, "fatal_wait: the fatal status was set while a command read waited");
      check(stop_holds == stop_waits, $sformatf(
            "fatal_wait: every waiting command read stayed offered (%0d of %0d)", stop_holds,
            stop_waits));
      check(bad_stops == 0, "fatal_wait: every run reached the fatal status and idle");
      check(pixel_responses == 131 && pixel_errors == 131, $sformatf(
            "fatal_wait: every stray write got an error response (%0d)", pixel_errors));
    end

    default: begin
      $display("  unknown case %s", test_case);
      failures++;
    end
  endcase

  check(u_axil.errors == 0, "register accesses completed");
  $display("tb_host: case %s: %0d checks, %0d failed", test_case, checks, failures);
  if (failures == 0) $display("RESULT PASS");
  else $display("RESULT FAIL");
  $finish;
end

initial begin
  #8000000;
  $display("tb_host: time-out");
  $display("RESULT FAIL");
  $finish;
end
