// Testbench bus invariants on the ntv_top ports
module ntv_tb_bus_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp
);

  localparam longint unsigned ADDRESS_LIMIT = 64'h100_0000_0000;
  localparam longint unsigned IBUF_MIN_BYTES = 64'h5_0000;

  typedef struct {
    bit open;
    longint unsigned dpb_base;
    longint unsigned dpb_bytes;
    longint unsigned ibuf_base;
    longint unsigned ibuf_bytes;
  } buffers_t;

  typedef struct {
    int opcode;
    int ctx;
    int unsigned tag;
    bit refused;
    int unsigned generation;  // OPEN count of the context when the command was fetched
    longint unsigned address;
    longint unsigned length;
    longint unsigned fetched_cycle;
    longint first_read;  // first read of the bitstream, -1 before it
  } command_t;

  // Ring placement from the register writes
  longint unsigned cmd_base = 0;
  longint unsigned cpl_base = 0;
  int unsigned cmd_entries;
  int unsigned cpl_entries;

  // Contexts as the command order defines them, and the buffers that writes may use
  bit ordered_open[NUM_CTX];
  int unsigned open_count[NUM_CTX];
  buffers_t buffers[NUM_CTX];
  command_t commands[$];
  int unsigned next_fetch = 0;

  // Cycle bound per command, counted from its fetch or the DONE before it
  longint unsigned job_cycle_limit = 2_000_000;
  longint unsigned oldest_age = 0;
  int unsigned errors = 0;
  int unsigned retired = 0;
  int unsigned fetched = 0;
  int unsigned fetch_requests = 0;
  longint unsigned now = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= 20) $display("tb_bus_check: ERROR %s", message);
  endfunction

  initial begin
    void'($value$plusargs("job_cycles=%d", job_cycle_limit));
    cmd_entries = 0;
    cpl_entries = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ordered_open[ctx] = 0;
      open_count[ctx] = 0;
      buffers[ctx] = '{default: 0};
    end
  end

  // Apply the refusal rules of the command table to one fetched command
  function automatic void take_command(logic [511:0] entry);
    command_t command;
    logic [7:0] opcode;
    int ctx;
    longint unsigned addr0;
    longint unsigned addr1;
    longint unsigned len0;
    longint unsigned len1;
    longint unsigned len2;
    opcode = entry[7:0];
    ctx = int'(entry[15:8]);
    addr0 = entry[127:64];
    addr1 = entry[191:128];
    len0 = longint'(entry[223:192]);
    len1 = longint'(entry[255:224]);
    len2 = longint'(entry[287:256]);
    command.opcode = int'(opcode);
    command.ctx = ctx;
    command.tag = entry[63:32];
    command.refused = ctx >= NUM_CTX || !(opcode inside {OP_OPEN, OP_DECODE, OP_FLUSH, OP_CLOSE});
    if (!command.refused) begin
      case (opcode)
        OP_OPEN: begin
          command.refused = ordered_open[ctx] || len0 < 3 || len0 > 32 || len1 == 0 ||
              len1 % 64 != 0 || addr0 % 64 != 0 || addr1 % 64 != 0 || addr0 >= ADDRESS_LIMIT ||
              addr1 >= ADDRESS_LIMIT || len2 < IBUF_MIN_BYTES || len2 % 64 != 0 ||
              addr0 + len0 * len1 > ADDRESS_LIMIT || addr1 + len2 > ADDRESS_LIMIT;
          if (!command.refused) begin
            ordered_open[ctx] = 1;
            open_count[ctx]++;
            buffers[ctx].open = 1;
            buffers[ctx].dpb_base = addr0;
            buffers[ctx].dpb_bytes = len0 * len1;
            buffers[ctx].ibuf_base = addr1;
            buffers[ctx].ibuf_bytes = len2;
          end
        end
        OP_DECODE: begin
          command.refused = !ordered_open[ctx] || addr0 >= ADDRESS_LIMIT ||
              addr0 + len0 > ADDRESS_LIMIT;
        end
        OP_FLUSH: command.refused = !ordered_open[ctx];
        default: begin
          command.refused = !ordered_open[ctx];
          if (!command.refused) ordered_open[ctx] = 0;
        end
      endcase
    end
    command.generation = ctx < NUM_CTX ? open_count[ctx] : 0;
    command.address = addr0;
    command.length = len0;
    command.fetched_cycle = now;
    command.first_read = -1;
    if (commands.size() == 0) oldest_age = 0;
    reuse_stale(command);
    commands.push_back(command);
    fetched++;
  endfunction

  // Collect command entries from the fetch reads of the command ring
  longint unsigned fetch_addresses[$];
  logic [511:0] fetch_entry;
  int unsigned fetch_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Reset closes every context, forgets every command and clears the ring registers
      fetch_addresses.delete();
      fetch_beat = 0;
      commands.delete();
      next_fetch = 0;
      cmd_base = 0;
      cpl_base = 0;
      cmd_entries = 0;
      cpl_entries = 0;
      oldest_age = 0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ordered_open[ctx] = 0;
        buffers[ctx].open = 0;
      end
    end else begin
      // Take the ring placement from register writes
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
        case (s_axil_awaddr)
          REG_CMD_BASE_LO: cmd_base[31:0] = {s_axil_wdata[31:6], 6'b0};
          REG_CMD_BASE_HI: cmd_base[39:32] = s_axil_wdata[7:0];
          REG_CMD_SIZE: begin
            cmd_entries = s_axil_wdata;
            next_fetch = 0;
          end
          REG_CPL_BASE_LO: cpl_base[31:0] = {s_axil_wdata[31:6], 6'b0};
          REG_CPL_BASE_HI: cpl_base[39:32] = s_axil_wdata[7:0];
          REG_CPL_SIZE: cpl_entries = s_axil_wdata;
          default: ;
        endcase
      end

      if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_HOST_CMD) begin
        fetch_addresses.push_back(longint'(m_axi_araddr));
        fetch_requests++;
      end
      if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == RD_HOST_CMD) begin
        fetch_entry[fetch_beat*256+:256] = m_axi_rdata;
        fetch_beat = m_axi_rlast ? 0 : 1;
        if (m_axi_rlast && fetch_addresses.size() > 0) begin
          longint unsigned address;
          int unsigned index;
          address = fetch_addresses.pop_front();
          if (cmd_entries != 0 && address >= cmd_base && address < cmd_base + cmd_entries * 64) begin
            index = int'((address - cmd_base) / 64);

            // A repeated read of the entry just taken is ignored, and any other order is an error
            if (index == next_fetch) begin
              take_command(fetch_entry);
              next_fetch = (next_fetch + 1) % cmd_entries;
            end else if (index != (next_fetch + cmd_entries - 1) % cmd_entries) begin
              report($sformatf("command entry %0d fetched, expected entry %0d", index, next_fetch));
            end
          end
        end
      end
    end
  end

  // Writes of each client must stay inside the buffers of its kind
  function automatic bit inside_buffers(int unsigned id, longint unsigned address);
    longint unsigned last;
    last = address + longint'(BURST_BYTES);
    if (id == WR_HOST_CPL)
      return cpl_entries != 0 && address >= cpl_base && last <= cpl_base + cpl_entries * 32;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!buffers[ctx].open) continue;
      case (id)
        WR_NAL_PS: begin
          if (address >= buffers[ctx].ibuf_base &&
              last <= buffers[ctx].ibuf_base + longint'(IBUF_RING_OFFSET))
            return 1;
        end
        WR_MBSYN_REC: begin
          if (address >= buffers[ctx].ibuf_base + longint'(IBUF_RING_OFFSET) &&
              last <= buffers[ctx].ibuf_base + buffers[ctx].ibuf_bytes)
            return 1;
        end
        default: begin
          if (address >= buffers[ctx].dpb_base &&
              last <= buffers[ctx].dpb_base + buffers[ctx].dpb_bytes)
            return 1;
        end
      endcase
    end
    return 0;
  endfunction

  logic aw_inside;
  always_comb aw_inside = inside_buffers(int'(m_axi_awid), longint'(m_axi_awaddr));

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready && !aw_inside)
      report($sformatf("write of ID %0d to 0x%0h outside the buffers of the current jobs",
                       m_axi_awid, m_axi_awaddr));
  end

  // Retire commands from the DONE entries written into the completion ring
  int unsigned write_ids[$];
  function automatic void take_done(logic [255:0] entry);
    command_t command;
    int unsigned status;
    status = int'(entry[23:16]);
    if (commands.size() == 0) begin
      report($sformatf("DONE ctx=%0d tag=%0d without a command waiting for it", entry[15:8],
                       entry[63:32]));
      return;
    end
    command = commands.pop_front();
    oldest_age = 0;
    retired++;
    if (int'(entry[15:8]) != command.ctx || entry[63:32] != command.tag)
      report($sformatf("DONE ctx=%0d tag=%0d out of order, the oldest command is ctx=%0d tag=%0d",
                       entry[15:8], entry[63:32], command.ctx, command.tag));
    else if (command.refused != (status == int'(ST_BAD_COMMAND)))
      report($sformatf("DONE ctx=%0d tag=%0d status %0d, the command is %s", command.ctx,
                       command.tag, status, command.refused ? "refused" : "valid"));

    // A closed context's buffers stay legal until the DONE of its CLOSE, unless an OPEN of the
    // same context was fetched after the CLOSE
    if (command.opcode == int'(OP_CLOSE) && !command.refused &&
        open_count[command.ctx] == command.generation)
      buffers[command.ctx].open = 0;
  endfunction

  // Write data follows the order of the write addresses, so the head ID owns each beat
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ids.delete();
    end else begin
      if (commands.size() > 0) oldest_age++;
      if (m_axi_awvalid && m_axi_awready) write_ids.push_back(int'(m_axi_awid));
      if (m_axi_wvalid && m_axi_wready && write_ids.size() > 0) begin
        if (write_ids[0] == WR_HOST_CPL && m_axi_wstrb != '0 && m_axi_wdata[7:0] == CPL_DONE)
          take_done(m_axi_wdata);
        if (m_axi_wlast) void'(write_ids.pop_front());
      end
    end
  end

  // Context fence: the next command of a context starts only after every transaction of the
  // context has its response. The fence begins at the first error response of the context, and
  // a DECODE of the context fetched after that error starts after the fence, so its first read
  // of its own bitstream must find no transaction of the context outstanding. A DECODE fetched
  // before the error that had not read its bitstream by then may start before or after the
  // fence, so while one exists only the transactions issued before the error are checked.
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  typedef struct {
    int ctx;
    longint unsigned address;
    longint unsigned issued;
    bit is_write;
  } pending_t;

  pending_t pending_reads[NUM_IDS][$];
  pending_t pending_writes[NUM_IDS][$];
  bit read_failed[NUM_IDS];
  longint fence_error_cycle[NUM_CTX];
  int unsigned context_errors[NUM_CTX];
  int unsigned fence_restarts[NUM_CTX];
  longint fence_restart_cycle[NUM_CTX];
  longint fence_restart_tag[NUM_CTX];
  int unsigned stale_transactions = 0;

  // Bitstream buffers of the commands that a fence ended, which no read may touch after the
  // next command of the context has started
  longint unsigned stale_low[NUM_CTX][$];
  longint unsigned stale_high[NUM_CTX][$];
  int unsigned stale_tag[NUM_CTX][$];

  initial begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      fence_error_cycle[ctx] = -1;
      fence_restart_cycle[ctx] = -1;
      fence_restart_tag[ctx] = -1;
      context_errors[ctx] = 0;
      fence_restarts[ctx] = 0;
    end
  end

  // Context of a burst from the buffers of the open contexts and the DECODEs not yet retired
  function automatic int owner(longint unsigned address, bit is_write);
    longint unsigned last;
    last = address + longint'(BURST_BYTES);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!buffers[ctx].open) continue;
      if (address < buffers[ctx].ibuf_base + buffers[ctx].ibuf_bytes &&
          last > buffers[ctx].ibuf_base)
        return ctx;
      if (address < buffers[ctx].dpb_base + buffers[ctx].dpb_bytes && last > buffers[ctx].dpb_base)
        return ctx;
    end
    if (!is_write) begin
      foreach (commands[i]) begin
        if (commands[i].opcode == int'(OP_DECODE) && !commands[i].refused &&
            address < commands[i].address + commands[i].length &&
            last > commands[i].address)
          return commands[i].ctx;
      end
    end
    return -1;
  endfunction

  // A DECODE of the context, fetched after its first error, whose bitstream this read covers
  function automatic int restarted_decode(int ctx, longint unsigned address);
    longint unsigned last;
    last = address + longint'(BURST_BYTES);
    foreach (commands[i]) begin
      if (commands[i].opcode == int'(OP_DECODE) && !commands[i].refused &&
          commands[i].ctx == ctx && commands[i].fetched_cycle > longint'(fence_error_cycle[ctx]) &&
          address < commands[i].address + commands[i].length && last > commands[i].address)
        return i;
    end
    return -1;
  endfunction

  // Report every transaction of the context that is still outstanding
  function automatic void check_fence_done(int ctx, int command, longint unsigned address);
    int unsigned left;
    longint unsigned bound;
    left = 0;
    bound = now;
    foreach (commands[i]) begin
      if (commands[i].opcode == int'(OP_DECODE) && !commands[i].refused &&
          commands[i].ctx == ctx && commands[i].fetched_cycle <= longint'(fence_error_cycle[ctx]) &&
          (commands[i].first_read < 0 || commands[i].first_read > fence_error_cycle[ctx]))
        bound = longint'(fence_error_cycle[ctx]);
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      foreach (pending_reads[id][i]) begin
        if (pending_reads[id][i].ctx != ctx || pending_reads[id][i].issued > bound) continue;
        left++;
        if (left <= 4)
          report($sformatf("context %0d: read of ID %0d at 0x%0h, issued at cycle %0d, still outstanding when DECODE tag=%0d (fetched after the error at cycle %0d) read its bitstream at 0x%0h, cycle %0d",
                           ctx, id, pending_reads[id][i].address, pending_reads[id][i].issued,
                           commands[command].tag, fence_error_cycle[ctx], address, now));
      end
      foreach (pending_writes[id][i]) begin
        if (pending_writes[id][i].ctx != ctx || pending_writes[id][i].issued > bound) continue;
        left++;
        if (left <= 4)
          report($sformatf("context %0d: write of ID %0d at 0x%0h, issued at cycle %0d, still outstanding when DECODE tag=%0d (fetched after the error at cycle %0d) read its bitstream at 0x%0h, cycle %0d",
                           ctx, id, pending_writes[id][i].address, pending_writes[id][i].issued,
                           commands[command].tag, fence_error_cycle[ctx], address, now));
      end
    end
    stale_transactions += left;
  endfunction

  // Keep the buffers of the DECODEs that had read their bitstream before the error, which the
  // fence ends, where the new command does not share them
  function automatic void mark_stale(int ctx, int command);
    stale_low[ctx].delete();
    stale_high[ctx].delete();
    stale_tag[ctx].delete();
    foreach (commands[i]) begin
      if (commands[i].opcode == int'(OP_DECODE) && !commands[i].refused && commands[i].ctx == ctx &&
          commands[i].first_read >= 0 && commands[i].first_read <= fence_error_cycle[ctx] &&
          commands[i].length != 0 &&
          (commands[i].address >= commands[command].address + commands[command].length ||
           commands[i].address + commands[i].length <= commands[command].address)) begin
        stale_low[ctx].push_back(commands[i].address);
        stale_high[ctx].push_back(commands[i].address + commands[i].length);
        stale_tag[ctx].push_back(commands[i].tag);
      end
    end
  endfunction

  // A read of a fenced command's bitstream after the next command has started. A burst that
  // also covers the buffer of a command still running is that command's read.
  function automatic bit live_buffer(longint unsigned address);
    foreach (commands[c]) begin
      bit stale;
      if (commands[c].opcode != int'(OP_DECODE) || commands[c].refused ||
          commands[c].ctx >= NUM_CTX || address >= commands[c].address + commands[c].length ||
          address + longint'(BURST_BYTES) <= commands[c].address)
        continue;
      stale = 0;
      foreach (stale_tag[commands[c].ctx][i])
        if (stale_tag[commands[c].ctx][i] == commands[c].tag) stale = 1;
      if (!stale) return 1;
    end
    return 0;
  endfunction

  function automatic void check_stale_read(longint unsigned address);
    if (live_buffer(address)) return;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      foreach (stale_low[ctx][i]) begin
        if (address < stale_high[ctx][i] && address + longint'(BURST_BYTES) > stale_low[ctx][i]) begin
          stale_transactions++;
          report($sformatf("context %0d: read at 0x%0h, cycle %0d, of the bitstream of DECODE tag=%0d, which the fence ended, after the next command started at cycle %0d",
                           ctx, address, now, stale_tag[ctx][i], fence_restart_cycle[ctx]));
        end
      end
    end
  endfunction

  // Forget the stale buffers that a newly fetched DECODE of the context reads again
  function automatic void reuse_stale(command_t command);
    if (command.opcode != int'(OP_DECODE) || command.refused || command.ctx >= NUM_CTX) return;
    for (int i = stale_low[command.ctx].size() - 1; i >= 0; i--) begin
      if (command.address / BURST_BYTES * BURST_BYTES < stale_high[command.ctx][i] &&
          command.address + command.length + longint'(BURST_BYTES) > stale_low[command.ctx][i])
          begin
        stale_low[command.ctx].delete(i);
        stale_high[command.ctx].delete(i);
        stale_tag[command.ctx].delete(i);
      end
    end
  endfunction

  // Note the first error response of a context
  function automatic void take_response(pending_t entry, bit failed);
    if (!failed || entry.ctx < 0) return;
    context_errors[entry.ctx]++;
    if (fence_error_cycle[entry.ctx] < 0) fence_error_cycle[entry.ctx] = longint'(now);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        pending_reads[id].delete();
        pending_writes[id].delete();
        read_failed[id] = 0;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        fence_error_cycle[ctx] = -1;
        stale_low[ctx].delete();
        stale_high[ctx].delete();
        stale_tag[ctx].delete();
      end
    end else begin
      now++;

      // Requests, with the start of a command after a fence
      if (m_axi_arvalid && m_axi_arready) begin
        int ctx;
        check_stale_read(longint'(m_axi_araddr));
        // A burst shared by two buffers counts for the older command
        foreach (commands[i]) begin
          if (commands[i].opcode == int'(OP_DECODE) && !commands[i].refused &&
              longint'(m_axi_araddr) < commands[i].address + commands[i].length &&
              longint'(m_axi_araddr) + longint'(BURST_BYTES) > commands[i].address) begin
            if (commands[i].first_read < 0) commands[i].first_read = longint'(now);
            break;
          end
        end
        ctx = owner(longint'(m_axi_araddr), 0);
        if (ctx >= 0 && fence_error_cycle[ctx] >= 0) begin
          int command;
          command = restarted_decode(ctx, longint'(m_axi_araddr));
          if (command >= 0) begin
            check_fence_done(ctx, command, longint'(m_axi_araddr));
            mark_stale(ctx, command);
            fence_error_cycle[ctx] = -1;
            fence_restarts[ctx]++;
            fence_restart_cycle[ctx] = longint'(now);
            fence_restart_tag[ctx] = longint'(commands[command].tag);
          end
        end
        pending_reads[m_axi_arid].push_back('{ctx: ctx, address: longint'(m_axi_araddr),
                                             issued: now, is_write: 0});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        pending_writes[m_axi_awid].push_back('{ctx: owner(longint'(m_axi_awaddr), 1),
                                              address: longint'(m_axi_awaddr), issued: now,
                                              is_write: 1});
      end

      // Responses, a read at its last beat
      if (m_axi_rvalid && m_axi_rready && pending_reads[m_axi_rid].size() > 0) begin
        if (m_axi_rresp != 2'b00) read_failed[m_axi_rid] = 1;
        if (m_axi_rlast) begin
          take_response(pending_reads[m_axi_rid].pop_front(), read_failed[m_axi_rid]);
          read_failed[m_axi_rid] = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && pending_writes[m_axi_bid].size() > 0)
        take_response(pending_writes[m_axi_bid].pop_front(), m_axi_bresp != 2'b00);
    end
  end

  // Concurrent forms of the invariants
  property write_inside;
    @(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> aw_inside;
  endproperty
  property command_retires;
    @(posedge clk) disable iff (!rst_n) oldest_age < job_cycle_limit;
  endproperty

  assert property (write_inside)
  else $error("tb_bus_check: write outside the buffers of the current jobs");
  assert property (command_retires)
  else $error("tb_bus_check: a command did not retire within %0d cycles", job_cycle_limit);

endmodule
