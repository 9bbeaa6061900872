// Multi-context command plans

// Include this inside ntv_top_tb after its slot checks and performance counters, which it uses.

localparam int PLAN_STREAMS = 32;
localparam int PLAN_SETTLE_CYCLES = 20_000;

string plan_path;

// Streams and their expected pictures
int plan_stream_count = 0;
int unsigned plan_stream_width[PLAN_STREAMS];
int unsigned plan_stream_height[PLAN_STREAMS];
int unsigned plan_stream_width_mbs[PLAN_STREAMS];
int unsigned plan_stream_height_mbs[PLAN_STREAMS];
bit plan_stream_mono[PLAN_STREAMS];
bit plan_stream_field[PLAN_STREAMS];
int unsigned plan_stream_frames[PLAN_STREAMS];
string plan_stream_path[PLAN_STREAMS];
frame_t plan_ffmpeg[PLAN_STREAMS][$];
frame_t plan_model[PLAN_STREAMS][$];

// Bindings per context: from a tag on, PIC entries show one stream from its first picture.
// Whole is 1 when every picture must be output, 0 when a prefix may be, 2 when every picture
// must be output unless the binding holds the job of a ring record error, and 3 when no picture
// may be output.
int unsigned plan_bind_tag[NUM_CTX][$];
int plan_bind_stream[NUM_CTX][$];
int plan_bind_whole[NUM_CTX][$];
int unsigned plan_bind_pics[NUM_CTX][$];
int unsigned plan_ctx_pics[NUM_CTX];

// Buffers given at the latest OPEN of each context
longint unsigned plan_dpb[NUM_CTX];
longint unsigned plan_ibuf[NUM_CTX];
int unsigned plan_ibuf_bytes[NUM_CTX];
int unsigned plan_slots[NUM_CTX];
int unsigned plan_slot_bytes[NUM_CTX];

// Events
int plan_fault_ctx[$];
int plan_fault_status[$];
int plan_saved_ctx = -1;
int plan_later_ctx = -1;
bit plan_expect_full = 0;
bit plan_expect_idle_at_end = 0;
int unsigned plan_loose_tag[NUM_CTX];
bit plan_fatal_seen = 0;
bit plan_fatal_done = 0;
int unsigned plan_pictures = 0;

// Address of the first ring access answered with an error, taken from the responses because
// every client keeps its responses in order
bit plan_fatal_armed = 0;
longint plan_fatal_address = -1;
longint unsigned plan_cmd_reads[$];
int unsigned plan_cmd_history[$];
longint unsigned plan_cpl_writes[$];
bit plan_cmd_read_failed = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    plan_cmd_reads.delete();
    plan_cpl_writes.delete();
    plan_cmd_read_failed = 0;
  end else if (plan_mode) begin
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_HOST_CMD) begin
      plan_cmd_reads.push_back(longint'(m_axi_araddr));
      plan_cmd_history.push_back(int'((longint'(m_axi_araddr) - CMD_BASE) / 64));
      if (plan_cmd_history.size() > 6) void'(plan_cmd_history.pop_front());
    end
    if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == WR_HOST_CPL)
      plan_cpl_writes.push_back(longint'(m_axi_awaddr));
    if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == RD_HOST_CMD &&
        plan_cmd_reads.size() > 0) begin
      if (m_axi_rresp != 2'b00) plan_cmd_read_failed = 1;
      if (m_axi_rlast) begin
        if (plan_cmd_read_failed && plan_fatal_armed && plan_fatal_address < 0)
          plan_fatal_address = plan_cmd_reads[0];
        void'(plan_cmd_reads.pop_front());
        plan_cmd_read_failed = 0;
      end
    end
    if (m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == WR_HOST_CPL &&
        plan_cpl_writes.size() > 0) begin
      if (m_axi_bresp != 2'b00 && plan_fatal_armed && plan_fatal_address < 0)
        plan_fatal_address = plan_cpl_writes[0];
      void'(plan_cpl_writes.pop_front());
    end
  end
end

// Several contexts under +perf
longint plan_perf_first_decode = -1;
int plan_perf_ctx = -1;
int unsigned plan_perf_serial = 0;
longint plan_perf_pic_start = 0;
longint plan_perf_last_step = 0;
longint plan_perf_refc = 0;
longint plan_perf_mbs = 0;
bit plan_perf_start_seen = 0;
int unsigned plan_perf_switches = 0;
longint plan_perf_switch_cycles = 0;
int plan_perf_fe_ctx = -1;
longint plan_perf_fe_last = 0;
int unsigned plan_perf_fe_switches = 0;
longint plan_perf_fe_switch_cycles = 0;

// Front end context at each fence, from the syntax ring writes
int plan_record_ctx = -1;
bit plan_fence_seen = 0;
int plan_fence_other[NUM_CTX];
int unsigned plan_fences = 0;
int unsigned plan_ctx_fences[NUM_CTX];

function automatic int plan_ctx_of_ring(longint unsigned address);
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    if (plan_ibuf_bytes[ctx] != 0 && address >= plan_ibuf[ctx] + longint'(IBUF_RING_OFFSET) &&
        address < plan_ibuf[ctx] + longint'(plan_ibuf_bytes[ctx]))
      return ctx;
  end
  return -1;
endfunction

always @(posedge clk) begin
  if (plan_mode && rst_n) begin
    if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == WR_MBSYN_REC)
      plan_record_ctx <= plan_ctx_of_ring(longint'(m_axi_awaddr));
    plan_fence_seen <= u_dut.ctxrst.req;
    if (u_dut.ctxrst.req && !plan_fence_seen) begin
      plan_fences++;
      plan_ctx_fences[u_dut.ctxrst.ctx]++;
      plan_fence_other[u_dut.ctxrst.ctx] = plan_record_ctx;
      $display("tb_top: plan: fence of context %0d begins at cycle %0d, the front end last wrote records of context %0d",
               u_dut.ctxrst.ctx, cycle, plan_record_ctx);
    end
  end
end

// Check one PIC entry at its write response against the stream bound to its context and tag
function automatic void plan_check_pic(longint unsigned entry);
  int ctx;
  int unsigned slot;
  int unsigned tag;
  int poc;
  int structure;
  int unsigned errmb;
  int binding;
  int stream;
  int unsigned index;
  string label;
  bit loose;
  ctx = int'(u_axi_mem.mem_read8(entry + 1));
  structure = int'(u_axi_mem.mem_read8(entry + 2));
  slot = int'(u_axi_mem.mem_read8(entry + 3));
  tag = u_axi_mem.mem_read32(entry + 4);
  poc = int'(u_axi_mem.mem_read32(entry + 8));
  errmb = u_axi_mem.mem_read32(entry + 12);
  checks++;
  plan_pictures++;
  binding = -1;
  if (ctx < NUM_CTX) begin
    foreach (plan_bind_tag[ctx][b]) if (tag >= plan_bind_tag[ctx][b]) binding = b;
  end
  if (binding < 0) begin
    fail($sformatf("PIC ctx=%0d tag=%0d slot=%0d: no stream is bound to this context and tag", ctx,
                   tag, slot));
    return;
  end
  stream = plan_bind_stream[ctx][binding];
  index = plan_bind_pics[ctx][binding];
  if (plan_bind_whole[ctx][binding] == 3) begin
    plan_bind_pics[ctx][binding]++;
    fail($sformatf("PIC ctx=%0d tag=%0d slot=%0d poc=%0d: no picture of this command may be output",
                   ctx, tag, slot, poc));
    return;
  end
  plan_bind_pics[ctx][binding]++;
  plan_ctx_pics[ctx]++;
  label = $sformatf("context %0d picture %0d (tag %0d, slot %0d, poc %0d)", ctx, index, tag, slot,
                    poc);
  if (index >= plan_stream_frames[stream]) begin
    fail($sformatf("%s: the stream has only %0d pictures", label, plan_stream_frames[stream]));
    return;
  end

  // Geometry of the context's stream for the slot readers
  width = plan_stream_width[stream];
  height = plan_stream_height[stream];
  width_mbs = plan_stream_width_mbs[stream];
  height_mbs = plan_stream_height_mbs[stream];
  frame_mbs_only = !plan_stream_field[stream];
  monochrome = plan_stream_mono[stream];
  slot_bytes = plan_slot_bytes[ctx];
  slot_dpb_base = plan_dpb[ctx];

  // Pictures from a held front end on are concealed, so only the stalled one is checked for it
  loose = plan_loose_tag[ctx] != 0 && tag >= plan_loose_tag[ctx];
  if (loose && tag == plan_loose_tag[ctx] && errmb == 0)
    fail($sformatf("%s: the picture of the stalled job reports no concealed macroblock", label));
  concealed_mode = loose;
  check_slot_tail(label, slot, poc, structure);
  concealed_mode = 0;
  if (!loose) begin
    if (errmb != 0) fail($sformatf("%s reports %0d errored macroblocks", label, errmb));
    void'(compare_frame({label, " vs ffmpeg"}, read_slot(slot), plan_ffmpeg[stream][index], width,
                        height));
    if (index < plan_model[stream].size())
      void'(compare_frame({label, " vs model"}, read_slot(slot), plan_model[stream][index], width,
                          height));
  end
  $display("tb_top: plan: %s checked at cycle %0d%s", label, cycle, loose ? " (concealed)" : "");
endfunction

// Bus error on one client of a context once its back end starts a picture
task automatic plan_buserr(int ctx, string client, int unsigned serial, int unsigned delay);
  int unsigned pulses;
  longint unsigned low;
  longint unsigned high;
  bit is_write;
  int unsigned id;
  low = plan_dpb[ctx];
  high = plan_dpb[ctx] + longint'(plan_slots[ctx]) * plan_slot_bytes[ctx] - 1;
  is_write = 0;
  case (client)
    "ring_read": begin
      id = RD_BECTL_REC;
      low = plan_ibuf[ctx] + longint'(IBUF_RING_OFFSET);
      high = plan_ibuf[ctx] + longint'(plan_ibuf_bytes[ctx]) - 1;
    end
    "col_read": id = RD_MVP_COL;
    "refc_read": id = RD_REFC;
    "motion_write": begin
      id = WR_MVP_MOTION;
      is_write = 1;
    end
    "pixel_write": begin
      id = WR_DBF_PIXEL;
      is_write = 1;
    end
    "desc_write": begin
      id = WR_DPB_DESC;
      is_write = 1;
    end
    default: begin
      fail($sformatf("plan: unknown bus error client %s", client));
      return;
    end
  endcase
  do @(posedge clk);
  while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == ctx &&
           u_dut.sync.pic.serial >= serial));

  // Wait a number of macroblocks into the picture
  pulses = 0;
  while (pulses < delay) begin
    @(posedge clk);
    if (u_dut.sync.dbf_pulse) pulses++;
  end
  u_axi_mem.err_lo = low;
  u_axi_mem.err_hi = high;
  u_axi_mem.err_range_resp = 2'b10;
  u_axi_mem.err_range_read_ids = '0;
  u_axi_mem.err_range_write_ids = '0;
  if (is_write) u_axi_mem.err_range_write_ids[id] = 1'b1;
  else u_axi_mem.err_range_read_ids[id] = 1'b1;
  u_axi_mem.err_range_once = 1;
  u_axi_mem.err_range_en = 1;
  $display("tb_top: plan: SLVERR armed on %s of context %0d at cycle %0d, %0d macroblocks into the picture, the front end last wrote records of context %0d",
           client, ctx, cycle, pulses, plan_record_ctx);
endtask

// Bitstream buffer of every DECODE and the cycle of its first read, to tell which commands had
// started when an error was answered
int unsigned plan_decode_tag[$];
int plan_decode_ctx[$];
longint unsigned plan_decode_low[$];
longint unsigned plan_decode_high[$];
longint plan_decode_first_read[$];

// Ring record error: the armed context and kind, the job hit and the cycle of the response
int plan_recerr_ctx = -1;
bit plan_recerr_write = 0;
string plan_recerr_response;
bit plan_recerr_hit = 0;
int plan_recerr_job = -1;
longint plan_recerr_tag = -1;
longint plan_recerr_hit_cycle = -1;
longint plan_recerr_cycle = -1;
bit plan_recerr_started = 0;
longint plan_last_pixel_response = -1;

// DECODE before which every command retires, so that the back end waits for its first record
longint plan_settle_tag = -1;
bit plan_settled = 0;

// Record reads of the faulted context, each with its number in the run of reads of one context
typedef struct {
  longint unsigned address;
  int unsigned turn;
  longint unsigned cycle;
} plan_ring_read_t;
plan_ring_read_t plan_ring_reads[$];
int plan_ring_read_ctx = -1;
int unsigned plan_ring_turn = 0;

always @(posedge clk) begin
  if (plan_mode && rst_n) begin
    // Mark the DECODE whose buffer a bitstream read falls in
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_HOST_DMA) begin
      foreach (plan_decode_low[i]) begin
        if (plan_decode_first_read[i] < 0 && longint'(m_axi_araddr) + 64 > plan_decode_low[i] &&
            longint'(m_axi_araddr) < plan_decode_high[i])
          plan_decode_first_read[i] = longint'(cycle);
      end
    end

    // Count record reads per run of one context
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_BECTL_REC) begin
      int ctx;
      ctx = plan_ctx_of_ring(longint'(m_axi_araddr));
      plan_ring_turn = ctx == plan_ring_read_ctx ? plan_ring_turn + 1 : 0;
      plan_ring_read_ctx = ctx;
      if (ctx == plan_recerr_ctx && ctx >= 0) begin
        plan_ring_reads.push_back('{address: longint'(m_axi_araddr), turn: plan_ring_turn,
                                    cycle: cycle});
        if (plan_ring_reads.size() > 64) void'(plan_ring_reads.pop_front());
      end
    end

    // Take the cycle of the errored response, and see whether the picture started before it
    if (plan_recerr_hit && plan_recerr_cycle < 0) begin
      if (!plan_recerr_write && m_axi_rvalid && m_axi_rready &&
          int'(m_axi_rid) == RD_BECTL_REC && m_axi_rresp != 2'b00)
        plan_recerr_cycle = longint'(cycle);
      if (plan_recerr_write && m_axi_bvalid && m_axi_bready &&
          int'(m_axi_bid) == WR_MBSYN_REC && m_axi_bresp != 2'b00)
        plan_recerr_cycle = longint'(cycle);
      if (u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == plan_recerr_ctx)
        plan_recerr_started = 1;
    end
    if (m_axi_bvalid && m_axi_bready && int'(m_axi_bid) == WR_DBF_PIXEL)
      plan_last_pixel_response = longint'(cycle);
  end
end

// Error on the picture record of one context: its first record read, once another context has
// output pictures and the back end has turned to it, or the write of the record
task automatic plan_record_error(int ctx, string kind, string response, int other,
                                 int unsigned pictures, int unsigned delay);
  int unsigned hits;
  int unsigned turn;
  longint unsigned burst;
  int job;
  bit found;
  plan_recerr_ctx = ctx;
  plan_recerr_write = kind == "write";
  plan_recerr_response = response;

  // Wait for pictures of the other context, then for a record read of it or the settled ring
  while (plan_ctx_pics[other] < pictures) @(posedge clk);
  if (plan_recerr_write) begin
    while (!plan_settled) @(posedge clk);
  end else begin
    do @(posedge clk);
    while (!(m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_BECTL_REC &&
             plan_ctx_of_ring(longint'(m_axi_araddr)) == other));
  end

  // Arm the memory on the picture record: kind and length in bytes 0 and 1, context in bits
  // 55 to 52
  u_axi_mem.err_word_lo = plan_ibuf[ctx] + longint'(IBUF_RING_OFFSET);
  u_axi_mem.err_word_hi = plan_ibuf[ctx] + longint'(plan_ibuf_bytes[ctx]) - 1;
  u_axi_mem.err_word_mask = 64'h00F0_0000_0000_FFFF;
  u_axi_mem.err_word_value = (64'(ctx) << 52) | (64'd1 << 8) | 64'(REC_PIC);
  u_axi_mem.err_word_resp = response == "DECERR" ? 2'b11 : 2'b10;
  u_axi_mem.err_word_read_ids = '0;
  u_axi_mem.err_word_write_ids = '0;
  if (plan_recerr_write) u_axi_mem.err_word_write_ids[WR_MBSYN_REC] = 1'b1;
  else u_axi_mem.err_word_read_ids[RD_BECTL_REC] = 1'b1;
  u_axi_mem.err_word_delay = delay;
  hits = u_axi_mem.err_word_hits;
  u_axi_mem.err_word_en = 1;
  $display("tb_top: plan: ring error: %s armed on the picture record %s of context %0d at cycle %0d, after %0d PIC entries of context %0d",
           response, plan_recerr_kind(), ctx, cycle, plan_ctx_pics[other], other);
  while (u_axi_mem.err_word_hits == hits) @(posedge clk);
  plan_recerr_hit = 1;
  plan_recerr_hit_cycle = longint'(cycle);
  job = int'(u_axi_mem.err_word_hit_head[59:56]);
  plan_recerr_job = job;
  burst = u_axi_mem.err_word_hit_burst;

  // Name the command of the job: job numbers count fetched commands from reset
  found = 0;
  foreach (u_dut.u_tb_bus_check.commands[i]) begin
    if ((u_dut.u_tb_bus_check.retired + i) % NUM_JOBS == job &&
        u_dut.u_tb_bus_check.commands[i].ctx == ctx) begin
      plan_recerr_tag = longint'(u_dut.u_tb_bus_check.commands[i].tag);
      found = 1;
    end
  end
  if (!found)
    fail($sformatf("ring error: no command of context %0d waiting to retire holds job %0d", ctx,
                   job));
  else if (plan_recerr_write && plan_recerr_tag != plan_settle_tag)
    fail($sformatf("ring error: the write error hit tag %0d, not the DECODE tag %0d submitted after the settle",
                   plan_recerr_tag, plan_settle_tag));

  // A read must be the first of its context since the back end read another context's ring
  if (!plan_recerr_write) begin
    turn = 32'hFFFF_FFFF;
    foreach (plan_ring_reads[i]) if (plan_ring_reads[i].address == burst) turn = plan_ring_reads[i].turn;
    if (turn != 0)
      fail($sformatf("ring error: the read at 0x%0h is read %0d of its context in a row, not the first",
                     burst, turn));
  end
  $display("tb_top: plan: ring error: %s on the %s of 0x%0h, picture record of context %0d job %0d (tag %0d) at 0x%0h, cycle %0d",
           response, plan_recerr_kind(), burst, ctx, job, plan_recerr_tag,
           u_axi_mem.err_word_hit_address, cycle);

  // The back end must not have started the picture before the error was answered
  while (plan_recerr_cycle < 0) @(posedge clk);
  $display("tb_top: plan: ring error: answered at cycle %0d, %0d cycles after the last pixel write response",
           plan_recerr_cycle, plan_recerr_cycle - plan_last_pixel_response);
  if (plan_recerr_started)
    fail($sformatf("ring error: a picture of context %0d started before the error was answered at cycle %0d, so the case did not reach a picture start",
                   ctx, plan_recerr_cycle));
endtask

function automatic string plan_recerr_kind();
  if (plan_recerr_write) return "write";
  return "read";
endfunction

// Failing DPB region of one context: from a point in one of its pictures every reference read
// or every pixel write into its DPB is answered SLVERR, until the context's next DECODE, bound
// from the restart tag on, reads its bitstream
int plan_region_ctx = -1;
string plan_region_client;
bit plan_region_write = 0;
int unsigned plan_region_id = 0;
int unsigned plan_region_restart = 0;
longint plan_region_hit_cycle = -1;
longint plan_region_boundary = -1;

// Transactions of the context on the bus, and the last response before the boundary
localparam int unsigned PLAN_AXI_IDS = 1 << AXI_ID_W;
bit plan_region_reads[PLAN_AXI_IDS][$];
bit plan_region_writes[PLAN_AXI_IDS][$];
bit plan_region_read_error[PLAN_AXI_IDS];
int plan_region_outstanding = 0;
int unsigned plan_region_requests = 0;
longint plan_region_last_cycle = -1;
bit plan_region_last_error = 0;
string plan_region_last;

function automatic bit plan_region_owns(longint unsigned address);
  int ctx;
  ctx = plan_region_ctx;
  if (plan_slots[ctx] != 0 && address >= plan_dpb[ctx] &&
      address < plan_dpb[ctx] + longint'(plan_slots[ctx]) * plan_slot_bytes[ctx])
    return 1;
  if (plan_ibuf_bytes[ctx] != 0 && address >= plan_ibuf[ctx] &&
      address < plan_ibuf[ctx] + longint'(plan_ibuf_bytes[ctx]))
    return 1;
  foreach (plan_decode_low[i]) begin
    if (plan_decode_ctx[i] == ctx && address + 64 > plan_decode_low[i] &&
        address < plan_decode_high[i])
      return 1;
  end
  return 0;
endfunction

// Bitstream read of a DECODE of the context from the restart tag on
function automatic bit plan_region_restarted(longint unsigned address);
  foreach (plan_decode_low[i]) begin
    if (plan_decode_ctx[i] == plan_region_ctx && plan_decode_tag[i] >= plan_region_restart &&
        address + 64 > plan_decode_low[i] && address < plan_decode_high[i])
      return 1;
  end
  return 0;
endfunction

// Note one response of the context
function automatic void plan_region_response(bit is_write, int unsigned id, bit failed);
  string kind;
  string response;
  kind = "read";
  if (is_write) kind = "write";
  response = "OKAY";
  if (failed) response = "SLVERR";
  plan_region_outstanding--;
  if (failed && plan_region_hit_cycle < 0 && is_write == plan_region_write && id == plan_region_id)
    plan_region_hit_cycle = longint'(cycle);
  if (plan_region_hit_cycle >= 0 && plan_region_boundary < 0) begin
    plan_region_last_cycle = longint'(cycle);
    plan_region_last_error = failed;
    plan_region_last = $sformatf("%s %s on ID %0d, %0d outstanding", kind, response, id,
                                 plan_region_outstanding);
  end
endfunction

always @(posedge clk) begin
  if (plan_mode && rst_n && plan_region_ctx >= 0) begin
    // Count the requests of the context
    if (m_axi_arvalid && m_axi_arready) begin
      bit owned;
      owned = plan_region_owns(longint'(m_axi_araddr));
      plan_region_reads[m_axi_arid].push_back(owned);
      if (owned) plan_region_outstanding++;
      if (int'(m_axi_arid) == RD_HOST_DMA && plan_region_boundary < 0 &&
          plan_region_restarted(longint'(m_axi_araddr)))
        plan_region_boundary = longint'(cycle);
      if (owned && plan_region_hit_cycle >= 0 && plan_region_boundary < 0) plan_region_requests++;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      bit owned;
      owned = plan_region_owns(longint'(m_axi_awaddr));
      plan_region_writes[m_axi_awid].push_back(owned);
      if (owned) plan_region_outstanding++;
      if (owned && plan_region_hit_cycle >= 0 && plan_region_boundary < 0) plan_region_requests++;
    end

    // Take the responses, a read at its last beat
    if (m_axi_rvalid && m_axi_rready && plan_region_reads[m_axi_rid].size() > 0) begin
      if (m_axi_rresp != 2'b00) plan_region_read_error[m_axi_rid] = 1;
      if (m_axi_rlast) begin
        if (plan_region_reads[m_axi_rid].pop_front())
          plan_region_response(0, int'(m_axi_rid), plan_region_read_error[m_axi_rid]);
        plan_region_read_error[m_axi_rid] = 0;
      end
    end
    if (m_axi_bvalid && m_axi_bready && plan_region_writes[m_axi_bid].size() > 0) begin
      if (plan_region_writes[m_axi_bid].pop_front())
        plan_region_response(1, int'(m_axi_bid), m_axi_bresp != 2'b00);
    end
  end
end

// Arm the region in a picture of the context, hold back the responses around the first error,
// and disarm at the boundary. A write error has its responses held from the start, because the
// back end issues no write of the picture after the error.
task automatic plan_region_error(int ctx, string client, int unsigned picture, int unsigned delay,
                                 int unsigned late, int unsigned span);
  int unsigned starts;
  int unsigned pulses;
  int unsigned saved_delay;
  bit start_seen;
  case (client)
    "refc_read": plan_region_id = RD_REFC;
    "pixel_write": begin
      plan_region_id = WR_DBF_PIXEL;
      plan_region_write = 1;
    end
    "motion_write": begin
      plan_region_id = WR_MVP_MOTION;
      plan_region_write = 1;
    end
    default: begin
      fail($sformatf("plan: unknown region client %s", client));
      return;
    end
  endcase

  // Wait for the back end to start the picture, then a number of macroblocks
  starts = 0;
  start_seen = 0;
  while (starts < picture) begin
    @(posedge clk);
    if (u_dut.sync.pic_start && !start_seen && int'(u_dut.sync.pic.ctx) == ctx) starts++;
    start_seen = u_dut.sync.pic_start;
  end
  pulses = 0;
  while (pulses < delay) begin
    @(posedge clk);
    if (u_dut.sync.dbf_pulse) pulses++;
  end

  // Fail every access of the client into the DPB
  u_axi_mem.err_lo = plan_dpb[ctx];
  u_axi_mem.err_hi = plan_dpb[ctx] + longint'(plan_slots[ctx]) * plan_slot_bytes[ctx] - 1;
  u_axi_mem.err_range_resp = 2'b10;
  u_axi_mem.err_range_read_ids = '0;
  u_axi_mem.err_range_write_ids = '0;
  if (plan_region_write) u_axi_mem.err_range_write_ids[plan_region_id] = 1'b1;
  else u_axi_mem.err_range_read_ids[plan_region_id] = 1'b1;
  u_axi_mem.err_range_once = 0;
  u_axi_mem.err_range_en = 1;
  saved_delay = u_axi_mem.b_delay[plan_region_id];
  if (plan_region_write) u_axi_mem.b_delay[plan_region_id] = late;
  $display("tb_top: plan: fence: SLVERR armed on every %s of context %0d into its DPB at cycle %0d, %0d macroblocks into picture %0d",
           client, ctx, cycle, pulses, picture);

  // Slow the reads issued soon after the first error, so that the fence waits for them
  while (plan_region_hit_cycle < 0) @(posedge clk);
  $display("tb_top: plan: fence: first SLVERR on %s of context %0d delivered at cycle %0d",
           client, ctx, plan_region_hit_cycle);
  if (!plan_region_write) begin
    fork
      begin
        int unsigned base;
        base = u_axi_mem.r_delay[plan_region_id];
        u_axi_mem.r_delay[plan_region_id] = base + late;
        repeat (span) @(posedge clk);
        u_axi_mem.r_delay[plan_region_id] = base;
      end
    join_none
  end

  // Heal the region once the next DECODE of the context has started
  while (plan_region_boundary < 0) @(posedge clk);
  u_axi_mem.err_range_en = 0;
  if (plan_region_write) u_axi_mem.b_delay[plan_region_id] = saved_delay;
  $display("tb_top: plan: fence: tag %0d of context %0d read its bitstream at cycle %0d, the last response of the context before it was a %s at cycle %0d",
           plan_region_restart, ctx, plan_region_boundary, plan_region_last,
           plan_region_last_cycle);
  $display("tb_top: plan: fence: context %0d issued %0d requests between the first error and tag %0d",
           ctx, plan_region_requests, plan_region_restart);
endtask

// Hold the command writer until the first error response has been delivered
task automatic plan_region_wait();
  longint unsigned since;
  since = cycle;
  while (plan_region_hit_cycle < 0 && cycle - since < timeout_cycles) @(posedge clk);
  if (plan_region_hit_cycle < 0)
    fail($sformatf("fence: no %s of context %0d was answered SLVERR within %0d cycles",
                   plan_region_client, plan_region_ctx, timeout_cycles));
  else
    $display("tb_top: plan: fence: writing the commands behind the error at cycle %0d", cycle);
endtask

// The fence must have ended on an error response, and the commands behind it must have run
function automatic void plan_region_summary();
  if (plan_region_ctx < 0) return;
  checks++;
  if (plan_region_hit_cycle < 0) begin
    fail($sformatf("fence: no %s of context %0d was answered SLVERR, so the case did not reach its condition",
                   plan_region_client, plan_region_ctx));
    return;
  end
  if (plan_region_boundary < 0)
    fail($sformatf("fence: no DECODE of context %0d from tag %0d on read its bitstream",
                   plan_region_ctx, plan_region_restart));
  else if (!plan_region_last_error)
    fail($sformatf("fence: the last response of context %0d before tag %0d started was a %s, not an error, so the case did not reach its condition",
                   plan_region_ctx, plan_region_restart, plan_region_last));
  foreach (drv_dones[i]) begin
    if (drv_dones[i].ctx == plan_region_ctx && drv_dones[i].tag >= plan_region_restart &&
        drv_dones[i].status != ST_OK)
      fail($sformatf("fence: context %0d (stream %s) DONE tag=%0d after the fence: expected OK, got %s",
                     plan_region_ctx, plan_ctx_stream(plan_region_ctx), drv_dones[i].tag,
                     drv_status_name(drv_dones[i].status)));
  end
endfunction

// Let every command retire before the next one is submitted
task automatic plan_settle();
  while (drv_expect.size() != 0) @(posedge clk);
  $display("tb_top: plan: ring error: every command retired at cycle %0d, before tag %0d",
           cycle, plan_settle_tag);
  plan_settled = 1;
  repeat (2) @(posedge clk);
endtask

// End a run in which no DONE entry comes for a number of cycles while commands wait
task automatic plan_hang_watch(int unsigned bound);
  int unsigned dones;
  longint unsigned since;
  dones = 0;
  since = cycle;
  forever begin
    @(posedge clk);
    if (drv_dones.size() != dones || drv_expect.size() == 0) begin
      dones = drv_dones.size();
      since = cycle;
    end else if (cycle - since >= bound) begin
      fail($sformatf("hang: no DONE for %0d cycles at cycle %0d, %0d commands waiting, the oldest %s ctx=%0d tag=%0d (stream %s), %0d reads and %0d writes outstanding",
                     bound, cycle, drv_expect.size(), plan_opcode_name(drv_expect[0].opcode),
                     drv_expect[0].ctx, drv_expect[0].tag, plan_ctx_stream(drv_expect[0].ctx),
                     u_axi_mem.rd_outstanding, u_axi_mem.wr_outstanding));
      if (dones > 0)
        $display("tb_top: plan: hang: the last DONE was ctx=%0d tag=%0d %s", drv_dones[dones-1].ctx,
                 drv_dones[dones-1].tag, drv_status_name(drv_dones[dones-1].status));
      foreach (plan_ctx_pics[ctx])
        if (plan_ctx_pics[ctx] != 0)
          $display("tb_top: plan: hang: context %0d output %0d pictures", ctx, plan_ctx_pics[ctx]);
      plan_summary();
      finish_test();
    end
  end
endtask

function automatic string plan_opcode_name(int opcode);
  case (opcode)
    OP_OPEN: return "OPEN";
    OP_DECODE: return "DECODE";
    OP_FLUSH: return "FLUSH";
    OP_CLOSE: return "CLOSE";
    default: return $sformatf("opcode %0d", opcode);
  endcase
endfunction

// Stream file bound last to a context
function automatic string plan_ctx_stream(int ctx);
  if (ctx < 0 || ctx >= NUM_CTX || plan_bind_stream[ctx].size() == 0) return "none";
  return plan_stream_path[plan_bind_stream[ctx][plan_bind_stream[ctx].size()-1]];
endfunction

// Clear the enable once every command has retired and wait for STATUS.IDLE
task automatic plan_expect_idle();
  bit idle;
  u_axil.axil_write(REG_CTRL, 32'h0);
  plan_wait_idle("idle at the end", idle);
  checks++;
  if (idle) $display("tb_top: plan: idle at cycle %0d with every command retired", cycle);
endtask

// Back end watchdog: hold one stage's ready low while it holds a macroblock of a context
task automatic plan_stage_stall(int ctx, string stage, int unsigned serial);
  int unsigned step;
  int unsigned held;
  step = stage == "itq" ? 3 : 4;
  do @(posedge clk);
  while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == ctx &&
           u_dut.sync.pic.serial >= serial));
  do @(posedge clk);
  while (!(u_dut.sync.dbf_pulse && u_dut.sync.step_valid[step-1]));
  // Force after the edge, so the pulse of this cycle still reaches every flop
  @(negedge clk);
  $display("tb_top: plan: holding the %s ready of context %0d low from cycle %0d", stage, ctx, cycle);
  if (step == 3) force u_dut.sync.itq_ready = 1'b0;
  else force u_dut.sync.inter_ready = 1'b0;
  held = 0;
  while (!u_dut.sync.flush && held < 3 * BE_WATCHDOG_CYCLES) begin
    @(posedge clk);
    held++;
  end
  if (step == 3) release u_dut.sync.itq_ready;
  else release u_dut.sync.inter_ready;
  if (held >= 3 * BE_WATCHDOG_CYCLES) fail("plan: the back end did not abandon the held picture");
  else if (held < BE_WATCHDOG_CYCLES - 1)
    fail($sformatf("plan: the back end abandoned the held picture after %0d cycles", held));
  else $display("tb_top: plan: picture abandoned after %0d held cycles, at cycle %0d", held, cycle);
endtask

// Front end watchdog: hold the CABAC request ready low in one macroblock for a number of cycles
task automatic plan_fe_stall(int unsigned mb, int unsigned hold);
  int unsigned seen;
  seen = 0;
  while (seen <= mb) begin
    @(posedge clk);
    if (u_dut.cabac.mb_start) seen++;
  end
  @(negedge clk);
  $display("tb_top: plan: holding the CABAC request ready low in macroblock %0d for %0d cycles from cycle %0d",
           mb, hold, cycle);
  force u_dut.cabac.req_ready = 1'b0;
  repeat (hold) @(posedge clk);
  @(negedge clk);
  release u_dut.cabac.req_ready;
  $display("tb_top: plan: CABAC request ready released at cycle %0d", cycle);
endtask

// Count AXI address requests of the decoder over a number of cycles
task automatic plan_quiet(input int unsigned span, output int unsigned requests);
  requests = 0;
  repeat (span) begin
    @(posedge clk);
    if (m_axi_arvalid || m_axi_awvalid) requests++;
  end
endtask

// Wait for STATUS.IDLE while the decoder still makes requests; 150,000 quiet cycles end the wait
localparam int unsigned PLAN_QUIET_LIMIT = 150_000;

task automatic plan_wait_idle(input string label, output bit idle);
  logic [31:0] status;
  idle = 0;
  forever begin
    u_axil.axil_read(REG_STATUS, status);
    if (status[0]) begin
      idle = 1;
      return;
    end
    if (cycle - last_activity > PLAN_QUIET_LIMIT) break;
    repeat (50) @(posedge clk);
  end
  fail($sformatf("%s: STATUS 0x%0h, IDLE not set and no AXI request for %0d cycles, at cycle %0d",
                 label, status, PLAN_QUIET_LIMIT, cycle));
endtask

// Clear the enable in mid picture, check the drain, then enable again
task automatic plan_drain(int ctx, int unsigned serial);
  logic [31:0] head_clear;
  logic [31:0] head_idle;
  logic [31:0] irq_status;
  int unsigned fetches_clear;
  int unsigned fetched_clear;
  int unsigned retired_clear;
  int unsigned requests;
  int unsigned pulses;
  longint unsigned clear_cycle;
  bit idle;
  do @(posedge clk);
  while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == ctx &&
           u_dut.sync.pic.serial >= serial));
  pulses = 0;
  while (pulses < 30) begin
    @(posedge clk);
    if (u_dut.sync.dbf_pulse) pulses++;
  end
  u_axil.axil_write(REG_IRQ_STATUS, 1 << IRQ_IDLE_BIT);
  u_axil.axil_write(REG_CTRL, 32'h0);
  clear_cycle = cycle;
  fetches_clear = u_dut.u_tb_bus_check.fetch_requests;
  fetched_clear = u_dut.u_tb_bus_check.fetched;
  retired_clear = u_dut.u_tb_bus_check.retired;
  u_axil.axil_read(REG_CMD_HEAD, head_clear);
  $display("tb_top: drain: enable cleared at cycle %0d in mid picture of context %0d, CMD_HEAD %0d, %0d commands fetched and not retired",
           clear_cycle, ctx, head_clear, fetched_clear - retired_clear);
  plan_wait_idle("drain", idle);
  if (!idle) return;
  u_axil.axil_read(REG_CMD_HEAD, head_idle);
  u_axil.axil_read(REG_IRQ_STATUS, irq_status);
  checks++;
  $display("tb_top: drain: STATUS.IDLE at cycle %0d, CMD_HEAD %0d, %0d command reads after the clear, %0d commands retired after the clear",
           cycle, head_idle, u_dut.u_tb_bus_check.fetch_requests - fetches_clear,
           u_dut.u_tb_bus_check.retired - retired_clear);
  // Allow the one read that was requested before the clear and not yet issued
  if (u_dut.u_tb_bus_check.fetch_requests > fetches_clear + 1)
    fail($sformatf("drain: %0d command reads issued after the enable was cleared",
                   u_dut.u_tb_bus_check.fetch_requests - fetches_clear));
  if ((head_idle - head_clear) % drv_cmd_entries > 2)
    fail($sformatf("drain: CMD_HEAD moved from %0d to %0d after the clear, more than two entries",
                   head_clear, head_idle));
  if (u_dut.u_tb_bus_check.commands.size() != 0)
    fail($sformatf("drain: %0d fetched commands not retired at STATUS.IDLE",
                   u_dut.u_tb_bus_check.commands.size()));
  if (!irq_status[IRQ_IDLE_BIT]) fail("drain: IRQ_STATUS.IDLE not set when STATUS.IDLE rose");
  if (drv_expect.size() == 0) fail("drain: no command was left queued in the ring");

  // Nothing may be fetched or written while idle
  plan_quiet(PLAN_SETTLE_CYCLES, requests);
  if (requests != 0)
    fail($sformatf("drain: %0d cycles with an AXI address request while idle", requests));
  else $display("tb_top: drain: no AXI request in %0d cycles while idle", PLAN_SETTLE_CYCLES);
  u_axil.axil_write(REG_CTRL, 32'h1);
  $display("tb_top: drain: enable set again at cycle %0d with %0d commands queued", cycle,
           drv_expect.size());
endtask

// Fatal error on the completion ring or the command ring, then drain
task automatic plan_fatal(string kind, int ctx, int unsigned serial);
  logic [31:0] status;
  logic [31:0] info;
  logic [31:0] irq_status;
  logic [31:0] head_idle;
  logic [31:0] tail_idle;
  logic [31:0] head_later;
  logic [31:0] tail_later;
  int unsigned requests;
  int unsigned waited;
  bit idle;
  do @(posedge clk);
  while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == ctx &&
           u_dut.sync.pic.serial >= serial));
  u_axi_mem.err_range_resp = 2'b10;
  u_axi_mem.err_range_read_ids = '0;
  u_axi_mem.err_range_write_ids = '0;
  if (kind == "cpl") begin
    u_axi_mem.err_lo = CPL_BASE;
    u_axi_mem.err_hi = CPL_BASE + longint'(drv_cpl_entries) * 32 - 1;
    u_axi_mem.err_range_write_ids[WR_HOST_CPL] = 1'b1;
  end else begin
    u_axi_mem.err_lo = CMD_BASE;
    u_axi_mem.err_hi = CMD_BASE + longint'(drv_cmd_entries) * 64 - 1;
    u_axi_mem.err_range_read_ids[RD_HOST_CMD] = 1'b1;
  end
  u_axi_mem.err_range_once = 1;
  u_axi_mem.err_range_en = 1;
  plan_fatal_armed = 1;
  $display("tb_top: fatal: SLVERR armed on the %s ring at cycle %0d", kind == "cpl" ? "completion" :
           "command", cycle);

  // Wait for the fatal status
  waited = 0;
  status = '0;
  while (!status[1] && waited < 2_000_000) begin
    repeat (50) @(posedge clk);
    waited += 50;
    u_axil.axil_read(REG_STATUS, status);
  end
  checks++;
  if (!status[1]) begin
    fail("fatal: STATUS.FATAL not set");
    plan_fatal_seen = 1;
    drv_abort = 1;
    plan_fatal_done = 1;
    return;
  end
  plan_fatal_seen = 1;
  drv_abort = 1;
  u_axil.axil_read(REG_FATAL_INFO, info);
  u_axil.axil_read(REG_IRQ_STATUS, irq_status);
  $display("tb_top: fatal: STATUS 0x%0h FATAL_INFO 0x%0h IRQ_STATUS 0x%0h irq %0b at cycle %0d",
           status, info, irq_status, irq, cycle);
  if (info[3:0] != (kind == "cpl" ? 4'd2 : 4'd1))
    fail($sformatf("fatal: FATAL_INFO.CAUSE %0d", info[3:0]));
  if (!irq_status[IRQ_FATAL_BIT] || !irq) fail("fatal: IRQ_STATUS.FATAL or irq not set");

  // Drain, then nothing moves
  plan_wait_idle("fatal", idle);
  if (idle) begin
    u_axil.axil_read(REG_CMD_HEAD, head_idle);
    u_axil.axil_read(REG_CPL_TAIL, tail_idle);
    $display("tb_top: fatal: STATUS.IDLE at cycle %0d, CMD_HEAD %0d, CPL_TAIL %0d", cycle,
             head_idle, tail_idle);
    // The failing entry keeps its ring index: a 64-byte completion burst holds two entries
    if (plan_fatal_address < 0) begin
      fail("fatal: no ring access was seen after arming");
    end else if (kind == "cmd") begin
      $display("tb_top: fatal: the last command entries read were %p, entry %0d failed",
               plan_cmd_history, (plan_fatal_address - CMD_BASE) / 64);
      if (head_idle != (plan_fatal_address - CMD_BASE) / 64)
        fail($sformatf("fatal: CMD_HEAD %0d, the failing entry is %0d", head_idle,
                       (plan_fatal_address - CMD_BASE) / 64));
    end else if (tail_idle != (plan_fatal_address - CPL_BASE) / 32 &&
                 tail_idle != (plan_fatal_address - CPL_BASE) / 32 + 1) begin
      fail($sformatf("fatal: CPL_TAIL %0d, the failing burst holds entries %0d and %0d", tail_idle,
                     (plan_fatal_address - CPL_BASE) / 32, (plan_fatal_address - CPL_BASE) / 32 + 1));
    end
    plan_quiet(PLAN_SETTLE_CYCLES, requests);
    u_axil.axil_read(REG_CMD_HEAD, head_later);
    u_axil.axil_read(REG_CPL_TAIL, tail_later);
    if (requests != 0)
      fail($sformatf("fatal: %0d cycles with an AXI address request while idle", requests));
    if (head_later != head_idle || tail_later != tail_idle)
      fail("fatal: CMD_HEAD or CPL_TAIL moved while idle");
    else
      $display("tb_top: fatal: no AXI request and no ring index change in %0d cycles while idle",
               PLAN_SETTLE_CYCLES);
  end else begin
    $display("tb_top: fatal: the decoder is reset together with the memory model instead");
  end
  plan_fatal_done = 1;
endtask

// Reset at idle after a fatal error, then program the rings again
task automatic plan_recover();
  logic [31:0] status;
  logic [31:0] info;
  logic [31:0] head;
  wait (plan_fatal_done);
  drv_monitor_on = 0;
  repeat (drv_min_gap + 2 * drv_poll_cycles) @(posedge clk);
  $display("tb_top: fatal: %0d commands without a DONE, reset at cycle %0d", drv_expect.size(),
           cycle);
  drv_expect.delete();
  rst_n = 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  repeat (2) @(posedge clk);
  u_axil.axil_read(REG_STATUS, status);
  u_axil.axil_read(REG_FATAL_INFO, info);
  u_axil.axil_read(REG_CMD_HEAD, head);
  checks++;
  if (status != 32'h1 || info != 0 || head != 0)
    fail($sformatf("fatal: after reset STATUS 0x%0h FATAL_INFO 0x%0h CMD_HEAD %0d", status, info,
                   head));
  drv_abort = 0;
  drv_init(CMD_BASE, drv_cmd_entries, CPL_BASE, drv_cpl_entries);
  fork
    drv_cpl_monitor();
  join_none
endtask

// Wait until every command of a context has retired
task automatic plan_wait_context(int ctx);
  bit waiting;
  int unsigned waited;
  waited = 0;
  do begin
    waiting = 0;
    foreach (drv_expect[i]) if (drv_expect[i].ctx == ctx) waiting = 1;
    if (waiting) begin
      repeat (100) @(posedge clk);
      waited += 100;
    end
  end while (waiting && waited < timeout_cycles);
  $display("tb_top: plan: every command of context %0d retired at cycle %0d", ctx, cycle);
endtask

function automatic int plan_status(string name);
  case (name)
    "OK": return ST_OK;
    "CONCEALED": return ST_CONCEALED;
    "BUS_ERROR": return ST_BUS_ERROR;
    "TIMEOUT": return ST_TIMEOUT;
    "ABORTED": return ST_ABORTED;
    "UNSUPPORTED": return ST_UNSUPPORTED;
    "BAD_COMMAND": return ST_BAD_COMMAND;
    default: return -1;
  endcase
endfunction

// Fence rounds: in each round one context fails, and a DECODE of it (tag 100 * round + 2) is
// written as soon as the first error response of the context has been delivered. Writes of the
// context into a stale region, a parameter set record that only the failing command carries,
// must not be issued once that DECODE has started after the fence, and neither may reads of it.
int plan_round = 0;
int plan_round_ctx = -1;
longint plan_round_start = -1;
longint plan_round_error = -1;
int unsigned plan_round_errors = 0;
int unsigned plan_round_fences = 0;
int unsigned plan_round_restarts = 0;
bit plan_round_restarted = 0;
int unsigned plan_round_failed = 0;
int unsigned plan_round_w_ready = 0;
int unsigned plan_round_aw_ready = 0;
longint unsigned plan_stale_low[$];
longint unsigned plan_stale_high[$];
int unsigned plan_stale_writes = 0;
int unsigned plan_after_stream_reads = 0;
int unsigned plan_after_store_reads = 0;
int unsigned plan_after_writes = 0;
longint unsigned plan_round_low = 0;
longint unsigned plan_round_high = 0;

// Work of the round's context seen at the ports after its first error, until the next command
always @(posedge clk) begin
  if (plan_mode && rst_n && plan_round_ctx >= 0 && plan_round_error >= 0 &&
      u_dut.u_tb_bus_check.fence_restart_tag[plan_round_ctx] != longint'(100 * plan_round + 2))
      begin
    if (m_axi_arvalid && m_axi_arready) begin
      if (longint'(m_axi_araddr) + 64 > plan_round_low && longint'(m_axi_araddr) < plan_round_high)
        plan_after_stream_reads++;
      if (longint'(m_axi_araddr) >= plan_ibuf[plan_round_ctx] &&
          longint'(m_axi_araddr) < plan_ibuf[plan_round_ctx] + longint'(IBUF_RING_OFFSET))
        plan_after_store_reads++;
    end
    if (m_axi_awvalid && m_axi_awready && longint'(m_axi_awaddr) >= plan_ibuf[plan_round_ctx] &&
        longint'(m_axi_awaddr) < plan_ibuf[plan_round_ctx] + longint'(plan_ibuf_bytes[plan_round_ctx]))
      plan_after_writes++;
  end
end

always @(posedge clk) begin
  if (plan_mode && rst_n && plan_round_ctx >= 0 &&
      u_dut.u_tb_bus_check.fence_restart_tag[plan_round_ctx] == longint'(100 * plan_round + 2))
    plan_round_restarted = 1;
  if (plan_mode && rst_n && plan_round_ctx >= 0 && m_axi_awvalid && m_axi_awready &&
      u_dut.u_tb_bus_check.fence_restart_tag[plan_round_ctx] == longint'(100 * plan_round + 2))
      begin
    foreach (plan_stale_low[i]) begin
      if (longint'(m_axi_awaddr) + 64 > plan_stale_low[i] &&
          longint'(m_axi_awaddr) <= plan_stale_high[i]) begin
        plan_stale_writes++;
        fail($sformatf("round %0d: write of ID %0d to 0x%0h, a parameter set record of the fenced command of context %0d, issued at cycle %0d after the next command started",
                       plan_round, m_axi_awid, m_axi_awaddr, plan_round_ctx, cycle));
      end
    end
  end
  if (plan_mode && rst_n && plan_round_ctx >= 0 && m_axi_arvalid && m_axi_arready &&
      u_dut.u_tb_bus_check.fence_restart_tag[plan_round_ctx] == longint'(100 * plan_round + 2))
      begin
    foreach (plan_stale_low[i]) begin
      if (longint'(m_axi_araddr) + 64 > plan_stale_low[i] &&
          longint'(m_axi_araddr) <= plan_stale_high[i]) begin
        plan_stale_writes++;
        fail($sformatf("round %0d: read of ID %0d at 0x%0h, a parameter set record of the fenced command of context %0d, issued at cycle %0d after the next command started",
                       plan_round, m_axi_arid, m_axi_araddr, plan_round_ctx, cycle));
      end
    end
  end
end

// Start a round: draw the write channel readies
task automatic plan_round_begin(int number, int ctx, int unsigned w_low, int unsigned w_high,
                                int unsigned aw_first, int unsigned aw_second);
  plan_round = number;
  plan_round_ctx = ctx;
  plan_round_start = longint'(cycle);
  plan_round_error = -1;
  plan_round_errors = u_dut.u_tb_bus_check.context_errors[ctx];
  plan_round_fences = plan_ctx_fences[ctx];
  plan_round_restarts = u_dut.u_tb_bus_check.fence_restarts[ctx];
  plan_round_restarted = 0;
  plan_after_stream_reads = 0;
  plan_after_store_reads = 0;
  plan_after_writes = 0;
  plan_round_w_ready = w_low + $urandom % (w_high - w_low + 1);
  plan_round_aw_ready = $urandom % 2 ? aw_first : aw_second;
  u_axi_mem.w_ready_pct = int'(plan_round_w_ready);
  u_axi_mem.aw_ready_pct = int'(plan_round_aw_ready);
  $display("tb_top: plan: round %0d begins at cycle %0d, WREADY %0d %%, AWREADY %0d %%", number,
           cycle, plan_round_w_ready, plan_round_aw_ready);
endtask

// Hold the command writer until an error response of the round's context has been delivered
task automatic plan_round_wait_error();
  longint unsigned since;
  since = cycle;
  while (u_dut.u_tb_bus_check.context_errors[plan_round_ctx] == plan_round_errors &&
         cycle - since < timeout_cycles)
    @(posedge clk);
  if (u_dut.u_tb_bus_check.context_errors[plan_round_ctx] == plan_round_errors) begin
    fail($sformatf("round %0d: no error response of context %0d within %0d cycles", plan_round,
                   plan_round_ctx, timeout_cycles));
    return;
  end
  plan_round_error = longint'(cycle);
  $display("tb_top: plan: round %0d: first error response of context %0d delivered at cycle %0d",
           plan_round, plan_round_ctx, cycle);
endtask

// End a round once every command has retired: one fence, one start after it, no stale write
task automatic plan_round_end();
  int unsigned fences;
  int unsigned restarts;
  int unsigned stale;
  string statuses;
  longint unsigned since;
  since = cycle;
  while (drv_expect.size() != 0 && cycle - since < timeout_cycles) @(posedge clk);
  repeat (2 * drv_poll_cycles + drv_min_gap) @(posedge clk);
  fences = plan_ctx_fences[plan_round_ctx] - plan_round_fences;
  restarts = u_dut.u_tb_bus_check.fence_restarts[plan_round_ctx] - plan_round_restarts;
  stale = plan_stale_writes;
  statuses = "";
  foreach (drv_dones[i]) begin
    if (drv_dones[i].ctx == plan_round_ctx && drv_dones[i].tag / 100 == plan_round)
      statuses = {statuses, $sformatf(" %0d %s", drv_dones[i].tag,
                                      drv_status_name(drv_dones[i].status))};
  end
  checks++;
  $display("tb_top: plan: round %0d ends at cycle %0d: context %0d%s, %0d fences, %0d errors, %0d commands started after the fence",
           plan_round, cycle, plan_round_ctx, statuses, fences,
           u_dut.u_tb_bus_check.context_errors[plan_round_ctx] - plan_round_errors, restarts);
  $display("tb_top: plan: round %0d: between the first error and the next command, %0d reads of the failing bitstream, %0d parameter set store reads and %0d intermediate buffer writes of context %0d",
           plan_round, plan_after_stream_reads, plan_after_store_reads, plan_after_writes,
           plan_round_ctx);
  if (drv_expect.size() != 0) begin
    fail($sformatf("round %0d: %0d commands not retired after %0d cycles", plan_round,
                   drv_expect.size(), timeout_cycles));
    plan_round_failed++;
  end else if (fences != 1 || !plan_round_restarted || plan_stale_writes != 0) begin
    fail($sformatf("round %0d: context %0d was fenced %0d times, tag %0d started after the fence %0d times and %0d stale writes were issued, expected 1, 1 and 0",
                   plan_round, plan_round_ctx, fences, 100 * plan_round + 2, plan_round_restarted,
                   stale));
    plan_round_failed++;
  end
  plan_stale_writes = 0;
endtask

// Run the plan file line by line
task automatic plan_run();
  int fd;
  string line;
  string verb;
  string text;
  string status;
  string name;
  string ffmpeg_file;
  string model_file;
  int ctx;
  int id;
  longint unsigned address;
  longint unsigned ibuf;
  int unsigned length;
  int unsigned tag;
  int unsigned value;
  int unsigned cmd_entries;
  int unsigned cpl_entries;
  int unsigned slow;
  int unsigned serial;
  int unsigned frame_bytes;
  int count;
  bit ok;
  frame_t frames[$];
  fd = $fopen(plan_path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot read the plan '%s'", plan_path));
    return;
  end
  for (int c = 0; c < NUM_CTX; c++) begin
    plan_loose_tag[c] = 0;
    plan_ibuf_bytes[c] = 0;
    plan_fence_other[c] = -2;
    plan_ctx_pics[c] = 0;
    plan_ctx_fences[c] = 0;
  end
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", verb) != 1) continue;
    case (verb)
      "rings": begin
        void'($sscanf(line, "%s %d %d %d", verb, cmd_entries, cpl_entries, slow));
        if (slow != 0) drv_min_gap = slow;
        drv_init(CMD_BASE, cmd_entries, CPL_BASE, cpl_entries);
        fork
          drv_cpl_monitor();
        join_none
      end
      "stream": begin
        count = $sscanf(line, "%s %d %s %h %d %d %d %d %d %d %d %s %s", verb, id, name, address,
                        plan_stream_width[plan_stream_count], plan_stream_height[plan_stream_count],
                        plan_stream_width_mbs[plan_stream_count],
                        plan_stream_height_mbs[plan_stream_count],
                        plan_stream_mono[plan_stream_count], plan_stream_field[plan_stream_count],
                        plan_stream_frames[plan_stream_count], ffmpeg_file, model_file);
        if (count != 13 || id != plan_stream_count || id >= PLAN_STREAMS) begin
          fail($sformatf("plan: bad stream line '%s'", line));
          continue;
        end
        value = u_axi_mem.mem_load_file(address, name);
        frame_bytes = plan_stream_width[id] * plan_stream_height[id] * 3 / 2;
        frames.delete();
        if (int'(value) <= 0 || load_frames(ffmpeg_file, frame_bytes, frames) <= 0)
          fail($sformatf("plan: cannot load stream %0d (%s) or its ffmpeg pictures", id, name));
        plan_ffmpeg[id] = frames;
        frames.delete();
        if (load_frames(model_file, frame_bytes, frames) <= 0)
          fail($sformatf("plan: cannot load the model pictures of stream %0d", id));
        plan_model[id] = frames;
        plan_stream_path[id] = name;
        if (plan_ffmpeg[id].size() != plan_stream_frames[id])
          fail($sformatf("plan: stream %0d has %0d ffmpeg pictures, the plan says %0d", id,
                         plan_ffmpeg[id].size(), plan_stream_frames[id]));
        plan_stream_count++;
      end
      "bind": begin
        void'($sscanf(line, "%s %d %d %d %d", verb, ctx, tag, id, value));
        plan_bind_tag[ctx].push_back(tag);
        plan_bind_stream[ctx].push_back(id);
        plan_bind_whole[ctx].push_back(int'(value));
        plan_bind_pics[ctx].push_back(0);
      end
      "buserr": begin
        void'($sscanf(line, "%s %d %s %d %d", verb, ctx, text, serial, value));
        plan_fault_ctx.push_back(ctx);
        plan_fault_status.push_back(ST_BUS_ERROR);
        fork
          plan_buserr(ctx, text, serial, value);
        join_none
      end
      "watchdog": begin
        void'($sscanf(line, "%s %d %s %d", verb, ctx, text, serial));
        plan_fault_ctx.push_back(ctx);
        plan_fault_status.push_back(ST_TIMEOUT);
        fork
          plan_stage_stall(ctx, text, serial);
        join_none
      end
      "drain": begin
        void'($sscanf(line, "%s %d %d", verb, ctx, serial));
        fork
          plan_drain(ctx, serial);
        join_none
      end
      "fatal": begin
        void'($sscanf(line, "%s %s %d %d", verb, text, ctx, serial));
        fork
          plan_fatal(text, ctx, serial);
        join_none
      end
      "fe_stall": begin
        void'($sscanf(line, "%s %d %d %d %d", verb, ctx, tag, serial, value));
        if (value > FE_WATCHDOG_CYCLES) plan_loose_tag[ctx] = tag;
        // The stall starts in macroblock serial of the access unit that tag carries
        fork
          plan_fe_stall((tag % 100) * plan_stream_width_mbs[0] * plan_stream_height_mbs[0] + serial,
                        value);
        join_none
      end
      "bdelay": begin
        // Write responses of one ID held back, so that an error answers late
        void'($sscanf(line, "%s %d %d", verb, id, value));
        u_axi_mem.b_delay[id] = value;
      end
      "rdelay": begin
        // Read data of one ID held back, by a fixed amount and a random span
        count = $sscanf(line, "%s %d %d %d", verb, id, value, serial);
        u_axi_mem.r_delay[id] = value;
        if (count == 4) u_axi_mem.r_delay_span[id] = serial;
      end
      "region_error": begin
        void'($sscanf(line, "%s %d %s %d %d %d %d %d", verb, ctx, text, serial, value, length, id,
                      plan_region_restart));
        plan_region_ctx = ctx;
        plan_region_client = text;
        plan_fault_ctx.push_back(ctx);
        plan_fault_status.push_back(ST_BUS_ERROR);
        fork
          plan_region_error(ctx, text, serial, value, length, id);
        join_none
      end
      "wait_error": plan_region_wait();
      "round": begin
        void'($sscanf(line, "%s %d %d %d %d %d %d", verb, serial, ctx, value, length, id, tag));
        plan_round_begin(int'(serial), ctx, value, length, id, tag);
      end
      "wait_round_error": plan_round_wait_error();
      "round_buffer": void'($sscanf(line, "%s %h %h", verb, plan_round_low, plan_round_high));
      "dma_error": begin
        // Fail the first bitstream read that covers one 32-byte word, its response held back
        void'($sscanf(line, "%s %h %d", verb, address, value));
        u_axi_mem.err_word_lo = address;
        u_axi_mem.err_word_hi = address;
        u_axi_mem.err_word_mask = '0;
        u_axi_mem.err_word_value = '0;
        u_axi_mem.err_word_resp = 2'b10;
        u_axi_mem.err_word_read_ids = '0;
        u_axi_mem.err_word_write_ids = '0;
        u_axi_mem.err_word_read_ids[RD_HOST_DMA] = 1'b1;
        u_axi_mem.err_word_delay = value;
        u_axi_mem.err_word_en = 1;
      end
      "round_end": plan_round_end();
      "stale": begin
        void'($sscanf(line, "%s %h %h", verb, address, ibuf));
        plan_stale_low.push_back(address);
        plan_stale_high.push_back(ibuf);
      end
      "write_memory": begin
        // Write responses after a fixed latency, and their valid chance
        void'($sscanf(line, "%s %d %d", verb, serial, value));
        u_axi_mem.b_latency = int'(serial);
        u_axi_mem.b_valid_pct = int'(value);
      end
      "error_range": begin
        // A region whose accesses of one ID are answered SLVERR for the whole run
        void'($sscanf(line, "%s %s %d %h %h", verb, text, id, address, ibuf));
        u_axi_mem.err_lo = address;
        u_axi_mem.err_hi = ibuf;
        u_axi_mem.err_range_resp = 2'b10;
        u_axi_mem.err_range_read_ids = '0;
        u_axi_mem.err_range_write_ids = '0;
        if (text == "write") u_axi_mem.err_range_write_ids[id] = 1'b1;
        else u_axi_mem.err_range_read_ids[id] = 1'b1;
        u_axi_mem.err_range_once = 0;
        u_axi_mem.err_range_en = 1;
      end
      "load": begin
        void'($sscanf(line, "%s %s %h", verb, name, address));
        if (u_axi_mem.mem_load_file(address, name) <= 0)
          fail($sformatf("plan: cannot load the buffers '%s'", name));
      end
      "memory": begin
        void'($sscanf(line, "%s %d %d %d", verb, serial, value, id));
        u_axi_mem.lat_min = serial;
        u_axi_mem.lat_max = value;
        u_axi_mem.ready_pct = id;
      end
      "record_error": begin
        void'($sscanf(line, "%s %d %s %s %d %d %d", verb, ctx, text, status, id, serial, value));
        fork
          plan_record_error(ctx, text, status, id, serial, value);
        join_none
      end
      "hang": begin
        void'($sscanf(line, "%s %d", verb, value));
        fork
          plan_hang_watch(value);
        join_none
      end
      "expect_idle": plan_expect_idle_at_end = 1;
      "settle": void'($sscanf(line, "%s %d", verb, plan_settle_tag));
      "expect_saved": void'($sscanf(line, "%s %d", verb, plan_saved_ctx));
      "expect_later_aborted": void'($sscanf(line, "%s %d", verb, plan_later_ctx));
      "expect_full": plan_expect_full = 1;
      "open": begin
        void'($sscanf(line, "%s %d %h %d %d %h %d %d %s", verb, ctx, address, serial, value, ibuf,
                      length, tag, status));
        if (plan_fatal_seen) continue;
        plan_dpb[ctx] = address;
        plan_ibuf[ctx] = ibuf;
        plan_ibuf_bytes[ctx] = length;
        plan_slots[ctx] = serial;
        plan_slot_bytes[ctx] = value;
        cmd_open(ctx, address, serial, value, ibuf, length, tag, plan_status(status));
      end
      "decode": begin
        void'($sscanf(line, "%s %d %h %d %d %s", verb, ctx, address, length, tag, status));
        if (plan_fatal_seen) continue;
        if (plan_perf_first_decode < 0) plan_perf_first_decode = longint'(cycle);
        plan_decode_tag.push_back(tag);
        plan_decode_ctx.push_back(ctx);
        plan_decode_low.push_back(address);
        plan_decode_high.push_back(address + longint'(length));
        plan_decode_first_read.push_back(-1);
        if (tag % 1000 == 500) begin
          foreach (plan_fault_ctx[i]) if (plan_fault_ctx[i] == ctx) plan_wait_context(ctx);
        end
        if (longint'(tag) == plan_settle_tag) plan_settle();
        cmd_decode(ctx, address, length, tag, plan_status(status));
      end
      "flush": begin
        void'($sscanf(line, "%s %d %d %s", verb, ctx, tag, status));
        if (!plan_fatal_seen) cmd_flush(ctx, tag, plan_status(status));
      end
      "close": begin
        void'($sscanf(line, "%s %d %d %s", verb, ctx, tag, status));
        if (!plan_fatal_seen) cmd_close(ctx, tag, plan_status(status));
      end
      "recover": begin
        plan_recover();
        plan_fatal_seen = 0;
      end
      "end": ;
      default: fail($sformatf("plan: unknown line '%s'", line));
    endcase
  end
  $fclose(fd);
  drv_wait_done(timeout_cycles, ok);
  repeat (2 * drv_poll_cycles + drv_min_gap) @(posedge clk);
  if (plan_expect_idle_at_end && ok) plan_expect_idle();
  plan_summary();
endtask

// Ring record error: the DONE entries of the faulted context pass by pass, and no TIMEOUT
// anywhere. Tags of a pass share their hundreds, and its FLUSH ends in 99.
function automatic void plan_recerr_summary();
  bit seen;
  longint fault_pass;
  longint last_pass;
  int aborted;
  if (plan_recerr_ctx < 0) return;
  checks++;
  if (!plan_recerr_hit) begin
    fail($sformatf("ring error: no picture record %s of context %0d was answered with %s, so the case did not reach its condition",
                   plan_recerr_kind(), plan_recerr_ctx, plan_recerr_response));
    return;
  end
  seen = 0;
  fault_pass = -1;
  last_pass = -1;
  aborted = 0;
  foreach (plan_decode_tag[d])
    if (plan_decode_ctx[d] == plan_recerr_ctx && longint'(plan_decode_tag[d] / 100) > last_pass)
      last_pass = longint'(plan_decode_tag[d] / 100);
  foreach (drv_dones[i]) begin
    int ctx;
    longint tag;
    int status;
    longint pass;
    bit flush;
    bit started;
    longint first_read;
    ctx = drv_dones[i].ctx;
    tag = drv_dones[i].tag;
    status = drv_dones[i].status;
    if (status == ST_TIMEOUT && ctx != plan_recerr_ctx)
      fail($sformatf("ring error: context %0d DONE tag=%0d: expected OK, got TIMEOUT", ctx, tag));
    if (ctx != plan_recerr_ctx || tag % 1000 < 100) continue;
    pass = tag / 100;
    flush = tag % 100 == 99;
    first_read = -1;
    foreach (plan_decode_tag[d])
      if (plan_decode_ctx[d] == ctx && longint'(plan_decode_tag[d]) == tag)
        first_read = plan_decode_first_read[d];
    started = !flush && first_read >= 0 && first_read < plan_recerr_cycle;
    if (!seen) begin
      if (status == ST_BUS_ERROR) begin
        seen = 1;
        fault_pass = pass;
        if (tag != plan_recerr_tag)
          fail($sformatf("ring error: context %0d tag=%0d: expected OK (the error hit tag %0d), got BUS_ERROR",
                         ctx, tag, plan_recerr_tag));
      end else if (tag == plan_recerr_tag) begin
        fail($sformatf("ring error: context %0d tag=%0d: expected BUS_ERROR, got %s", ctx, tag,
                       drv_status_name(status)));
      end else if (status != ST_OK) begin
        fail($sformatf("ring error: context %0d tag=%0d before the error: expected OK, got %s", ctx,
                       tag, drv_status_name(status)));
      end
    end else if (pass == fault_pass) begin
      // Commands that had started end ABORTED; the rest run on the cleared context
      if (status == ST_ABORTED) aborted++;
      if (started && status != ST_ABORTED)
        fail($sformatf("ring error: context %0d tag=%0d, started at cycle %0d before the error at cycle %0d: expected ABORTED, got %s",
                       ctx, tag, first_read, plan_recerr_cycle, drv_status_name(status)));
      else if (flush && !(status inside {ST_ABORTED, ST_OK}))
        fail($sformatf("ring error: context %0d FLUSH tag=%0d after the error: expected ABORTED or OK, got %s",
                       ctx, tag, drv_status_name(status)));
      else if (!flush && !(status inside {ST_ABORTED, ST_CONCEALED}))
        fail($sformatf("ring error: context %0d tag=%0d after the error: expected ABORTED, or CONCEALED without parameter sets, got %s",
                       ctx, tag, drv_status_name(status)));
    end else if (status != ST_OK) begin
      fail($sformatf("ring error: context %0d tag=%0d in a later pass: expected OK, got %s", ctx,
                     tag, drv_status_name(status)));
    end
  end
  if (!seen)
    fail($sformatf("ring error: context %0d tag=%0d: expected BUS_ERROR, got no BUS_ERROR DONE",
                   plan_recerr_ctx, plan_recerr_tag));
  else if (fault_pass == last_pass && drv_expect.size() == 0)
    fail($sformatf("ring error: the error fell in the last pass of context %0d, so no pass after it shows the context decoding again",
                   plan_recerr_ctx));
  $display("tb_top: plan: ring error: context %0d BUS_ERROR tag %0d, %0d ABORTED after it, %0d fences",
           plan_recerr_ctx, plan_recerr_tag, aborted, plan_fences);
endfunction

// Results per context: pictures, fault statuses and the rings
function automatic void plan_summary();
  for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
    foreach (plan_bind_tag[ctx][b]) begin
      int stream;
      bit whole;
      stream = plan_bind_stream[ctx][b];
      whole = plan_bind_whole[ctx][b] == 1 ||
          (plan_bind_whole[ctx][b] == 2 && !(ctx == plan_recerr_ctx &&
           plan_recerr_tag >= longint'(plan_bind_tag[ctx][b]) &&
           (b + 1 == plan_bind_tag[ctx].size() || plan_recerr_tag < longint'(plan_bind_tag[ctx][b+1]))));
      checks++;
      if (plan_bind_whole[ctx][b] == 3) begin
        $display("tb_top: plan: context %0d from tag %0d: %0d pictures output, none allowed", ctx,
                 plan_bind_tag[ctx][b], plan_bind_pics[ctx][b]);
        continue;
      end
      $display("tb_top: plan: context %0d from tag %0d: %0d of %0d pictures output%s", ctx,
               plan_bind_tag[ctx][b], plan_bind_pics[ctx][b], plan_stream_frames[stream],
               whole ? "" : " (a prefix may be output)");
      if (whole && plan_bind_pics[ctx][b] != plan_stream_frames[stream])
        fail($sformatf("context %0d from tag %0d output %0d pictures, ffmpeg has %0d", ctx,
                       plan_bind_tag[ctx][b], plan_bind_pics[ctx][b],
                       plan_stream_frames[stream]));
    end
  end

  // A fenced context: jobs before the fault end OK, exactly one ends with the fault status, and
  // later jobs of the first binding end ABORTED or run on a cleared context
  foreach (plan_fault_ctx[f]) begin
    int ctx;
    int faults;
    int aborted;
    int unsigned fault_tag;
    int unsigned restart_tag;
    bit next_checked;
    ctx = plan_fault_ctx[f];
    faults = 0;
    aborted = 0;
    fault_tag = 0;
    next_checked = 0;
    restart_tag = plan_bind_tag[ctx].size() > 1 ? plan_bind_tag[ctx][1] : 32'hFFFF_FFFF;
    checks++;
    foreach (drv_dones[i]) begin
      if (drv_dones[i].ctx != ctx || drv_dones[i].tag >= restart_tag) continue;
      if (drv_dones[i].status == plan_fault_status[f]) begin
        faults++;
        fault_tag = drv_dones[i].tag;
      end else if (faults == 0 && drv_dones[i].status != ST_OK) begin
        fail($sformatf("context %0d: DONE tag=%0d %s before the fault", ctx, drv_dones[i].tag,
                       drv_status_name(drv_dones[i].status)));
      end else if (faults > 0) begin
        if (drv_dones[i].status == ST_ABORTED) aborted++;
        else if (drv_dones[i].status inside {ST_BUS_ERROR, ST_TIMEOUT, ST_BAD_COMMAND})
          fail($sformatf("context %0d: DONE tag=%0d %s after the fault", ctx, drv_dones[i].tag,
                         drv_status_name(drv_dones[i].status)));
        if (ctx == plan_later_ctx && !next_checked && drv_dones[i].tag % 1000 >= 100) begin
          next_checked = 1;
          if (drv_dones[i].status != ST_ABORTED)
            fail($sformatf("context %0d: the job after the %s job, tag=%0d, ended %s, not ABORTED",
                           ctx, drv_status_name(plan_fault_status[f]), drv_dones[i].tag,
                           drv_status_name(drv_dones[i].status)));
        end
      end
    end
    $display("tb_top: plan: context %0d: %0d %s (tag %0d) and %0d ABORTED jobs", ctx, faults,
             drv_status_name(plan_fault_status[f]), fault_tag, aborted);
    if (faults != 1)
      fail($sformatf("context %0d: %0d jobs ended %s, expected 1", ctx, faults,
                     drv_status_name(plan_fault_status[f])));
    if (ctx == plan_later_ctx && !next_checked)
      fail($sformatf("context %0d: no job followed the %s job", ctx,
                     drv_status_name(plan_fault_status[f])));
  end
  plan_recerr_summary();
  plan_region_summary();
  if (plan_round > 0)
    $display("tb_top: plan: rounds: %0d of %0d failed", plan_round_failed, plan_round);
  if (plan_saved_ctx >= 0) begin
    checks++;
    if (plan_fence_other[plan_saved_ctx] < 0 || plan_fence_other[plan_saved_ctx] == plan_saved_ctx)
      fail($sformatf("context %0d was not fenced while another context held the front end (last records of context %0d)",
                     plan_saved_ctx, plan_fence_other[plan_saved_ctx]));
  end
  $display("tb_top: plan: %0d pictures, %0d fences, command ring full %0d times, completion ring full %0d times",
           plan_pictures, plan_fences, drv_cmd_full, drv_cpl_full);
  if (plan_expect_full && (drv_cmd_full == 0 || drv_cpl_full == 0))
    fail("the command ring or the completion ring never ran full");
endfunction

// Several contexts under +perf: whole-decoder cycles per macroblock, the gaps at each context
// switch and the prediction read bytes of every back end picture
always @(posedge clk) begin
  if (plan_mode && perf_mode && rst_n && plan_perf_first_decode >= 0) begin
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_REFC)
      plan_perf_refc += longint'(m_axi_arlen + 1) * (AXI_DATA_W / 8);
    if (u_dut.sync.dbf_pulse && u_dut.sync.step_valid[6]) plan_perf_mbs++;
    if (u_dut.sync.dbf_pulse && u_dut.sync.step_valid != '0) plan_perf_last_step = longint'(cycle);

    // Back end: one line per picture, and the gap at each change of context
    plan_perf_start_seen <= u_dut.sync.pic_start;
    if (u_dut.sync.pic_start && !plan_perf_start_seen) begin
      if (plan_perf_ctx >= 0) begin
        $display("perf: contexts: picture ctx=%0d serial=%0d cycles=%0d refc_bytes=%0d end=%0d",
                 plan_perf_ctx, plan_perf_serial, plan_perf_last_step - plan_perf_pic_start,
                 plan_perf_refc, plan_perf_last_step);
        if (int'(u_dut.sync.pic.ctx) != plan_perf_ctx) begin
          plan_perf_switches++;
          plan_perf_switch_cycles += longint'(cycle) - plan_perf_last_step;
          $display("perf: contexts: back end switch %0d from context %0d to %0d: %0d cycles",
                   plan_perf_switches, plan_perf_ctx, u_dut.sync.pic.ctx,
                   longint'(cycle) - plan_perf_last_step);
        end
        $display("perf: contexts: whole decoder %0d cycles for %0d macroblocks, %0.1f cycles per macroblock",
                 longint'(cycle) - plan_perf_first_decode, plan_perf_mbs,
                 real'(longint'(cycle) - plan_perf_first_decode) / real'(plan_perf_mbs));
        $fflush();
      end
      plan_perf_ctx = int'(u_dut.sync.pic.ctx);
      plan_perf_serial = int'(u_dut.sync.pic.serial);
      plan_perf_pic_start = longint'(cycle);
      plan_perf_refc = 0;
    end

    // Front end: the gap between the last ring record of one context and the first of the next
    if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == WR_MBSYN_REC) begin
      int ctx;
      ctx = plan_ctx_of_ring(longint'(m_axi_awaddr));
      if (plan_perf_fe_ctx >= 0 && ctx != plan_perf_fe_ctx) begin
        plan_perf_fe_switches++;
        plan_perf_fe_switch_cycles += longint'(cycle) - plan_perf_fe_last;
        $display("perf: contexts: front end switch %0d from context %0d to %0d: %0d cycles",
                 plan_perf_fe_switches, plan_perf_fe_ctx, ctx, longint'(cycle) - plan_perf_fe_last);
      end
      plan_perf_fe_ctx = ctx;
      plan_perf_fe_last = longint'(cycle);
    end
  end
end

function automatic void plan_perf_report();
  if (!perf_mode) return;
  $display("perf: contexts: picture ctx=%0d serial=%0d cycles=%0d refc_bytes=%0d end=%0d (last, may be partial)",
           plan_perf_ctx, plan_perf_serial, plan_perf_last_step - plan_perf_pic_start, plan_perf_refc,
           plan_perf_last_step);
  $display("perf: contexts: whole decoder %0d cycles for %0d macroblocks, %0.1f cycles per macroblock",
           longint'(cycle) - plan_perf_first_decode, plan_perf_mbs,
           plan_perf_mbs ? real'(longint'(cycle) - plan_perf_first_decode) / real'(plan_perf_mbs) :
           0.0);
  $display("perf: contexts: back end %0d switches, %0.1f cycles each on average; front end %0d switches, %0.1f cycles each",
           plan_perf_switches,
           plan_perf_switches ? real'(plan_perf_switch_cycles) / plan_perf_switches : 0.0,
           plan_perf_fe_switches,
           plan_perf_fe_switches ? real'(plan_perf_fe_switch_cycles) / plan_perf_fe_switches : 0.0);
endfunction
