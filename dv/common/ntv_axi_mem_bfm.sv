// AXI4 slave memory model
module ntv_axi_mem_bfm #(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 256,
    parameter int unsigned SEED   = 1
) (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    output logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic wvalid,
    output logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [ID_W-1:0] bid,
    output logic [1:0] bresp,
    input logic arvalid,
    output logic arready,
    input logic [ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    output logic rvalid,
    input logic rready,
    output logic [ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast
);

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    longint unsigned due;
    logic [1:0] resp;
  } txn_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [DATA_W/8-1:0] strb;
    logic last;
  } wbeat_t;

  // Sparse store of 64-byte lines, each with a mask of its written bytes; unwritten bytes read
  // as fill_byte. Whole lines keep a 1080p run to a few hundred megabytes, where a map entry
  // per byte took gigabytes.
  localparam int unsigned LINE_BYTES = 64;
  typedef struct packed {
    logic [LINE_BYTES-1:0]   written;
    logic [8*LINE_BYTES-1:0] data;
  } line_t;
  line_t lines[longint unsigned];
  logic [7:0] fill_byte = 8'h00;

  // Knobs a test may change at any time
  int unsigned lat_min = 100;
  int unsigned lat_max = 140;
  int unsigned ready_pct = 70;  // chance that a ready is high in a cycle
  int aw_ready_pct = -1;  // AWREADY and WREADY chances of their own; -1 follows ready_pct
  int w_ready_pct = -1;
  int unsigned valid_pct = 80;  // chance that a waiting response is offered in a cycle
  int b_valid_pct = -1;  // the same for write responses; -1 follows valid_pct
  int b_latency = -1;  // fixed write response latency after the last beat; -1 draws it
  int unsigned interleave_pct = 0;  // chance that read data switches to another ID mid-burst
  int unsigned b_delay[NUM_IDS];  // extra write-response delay per ID
  int unsigned r_delay[NUM_IDS];  // extra read latency per ID
  int unsigned r_delay_span[NUM_IDS];  // further read latency per ID, drawn from 0 to the span
  bit err_range_en = 0;
  longint unsigned err_lo = 0;
  longint unsigned err_hi = 0;
  logic [1:0] err_range_resp = 2'b10;
  bit [NUM_IDS-1:0] err_range_read_ids = '1;  // IDs whose reads the range fails
  bit [NUM_IDS-1:0] err_range_write_ids = '1;
  bit err_range_once = 0;  // disarm the range after its first failed burst
  int unsigned err_nth_read = 0;  // 1-based; 0 disables
  int unsigned err_nth_write = 0;
  logic [1:0] err_nth_resp = 2'b10;

  // Error on the first burst, once armed, that carries a 32-byte word whose first eight bytes
  // match err_word_value under err_word_mask. Reads are matched on the memory contents when
  // the address is taken, and writes on their data when the burst is complete. The errored
  // response comes err_word_delay cycles later than usual.
  localparam int unsigned WORD_BYTES = 32;
  bit err_word_en = 0;
  longint unsigned err_word_lo = 0;
  longint unsigned err_word_hi = 0;
  logic [63:0] err_word_mask = '0;
  logic [63:0] err_word_value = '0;
  logic [1:0] err_word_resp = 2'b10;
  bit [NUM_IDS-1:0] err_word_read_ids = '0;
  bit [NUM_IDS-1:0] err_word_write_ids = '0;
  int unsigned err_word_delay = 0;
  int unsigned err_word_hits = 0;
  bit err_word_hit_write = 0;
  int unsigned err_word_hit_id = 0;
  longint unsigned err_word_hit_burst = 0;
  longint unsigned err_word_hit_address = 0;
  logic [63:0] err_word_hit_head = '0;

  // Statistics and protocol checks
  int unsigned reads_accepted = 0;
  int unsigned writes_accepted = 0;
  int unsigned writes_done = 0;
  int unsigned error_responses = 0;
  int unsigned protocol_errors = 0;
  int unsigned max_reads_outstanding = 0;
  int unsigned max_writes_outstanding = 0;

  txn_t rd_queue[NUM_IDS][$];
  txn_t aw_queue[$];
  wbeat_t w_queue[$];
  txn_t b_queue[NUM_IDS][$];
  longint unsigned cycle = 0;
  int unsigned rd_outstanding = 0;
  int unsigned wr_outstanding = 0;
  bit r_busy = 0;
  int unsigned r_id = 0;
  int unsigned beat_of[NUM_IDS];

  initial begin
    int unsigned run_seed;
    run_seed = 0;
    void'($value$plusargs("verilator+seed+%d", run_seed));
    void'($urandom(SEED + run_seed * 7919));
    for (int i = 0; i < NUM_IDS; i++) begin
      b_delay[i] = 0;
      r_delay[i] = 0;
      r_delay_span[i] = 0;
      beat_of[i] = 0;
    end
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  end

  // Byte access for tests
  function automatic logic [7:0] mem_read8(longint unsigned addr);
    longint unsigned tag = addr / LINE_BYTES;
    int unsigned lane = int'(addr % LINE_BYTES);
    if (!lines.exists(tag) || !lines[tag].written[lane]) return fill_byte;
    return lines[tag].data[8*lane+:8];
  endfunction

  function automatic void mem_write8(longint unsigned addr, logic [7:0] value);
    longint unsigned tag = addr / LINE_BYTES;
    int unsigned lane = int'(addr % LINE_BYTES);
    if (!lines.exists(tag)) lines[tag] = '0;
    lines[tag].data[8*lane+:8] = value;
    lines[tag].written[lane] = 1'b1;
  endfunction

  function automatic logic [31:0] mem_read32(longint unsigned addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = mem_read8(addr + longint'(i));
    return value;
  endfunction

  function automatic void mem_write32(longint unsigned addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) mem_write8(addr + longint'(i), value[8*i+:8]);
  endfunction

  function automatic logic [63:0] mem_read64(longint unsigned addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = mem_read8(addr + longint'(i));
    return value;
  endfunction

  function automatic void mem_write64(longint unsigned addr, logic [63:0] value);
    for (int i = 0; i < 8; i++) mem_write8(addr + longint'(i), value[8*i+:8]);
  endfunction

  function automatic void mem_write_bytes(longint unsigned addr, logic [7:0] bytes[$]);
    foreach (bytes[i]) mem_write8(addr + longint'(i), bytes[i]);
  endfunction

  function automatic void mem_read_bytes(longint unsigned addr, int unsigned count,
                                         ref logic [7:0] bytes[$]);
    bytes.delete();
    for (int unsigned i = 0; i < count; i++) bytes.push_back(mem_read8(addr + longint'(i)));
  endfunction

  function automatic void mem_fill(longint unsigned addr, int unsigned count, logic [7:0] value);
    for (int unsigned i = 0; i < count; i++) mem_write8(addr + longint'(i), value);
  endfunction

  // Load a binary file; returns its length, or -1 if it cannot be opened
  function automatic int mem_load_file(longint unsigned addr, string path);
    int fd;
    int ch;
    int count;
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    count = 0;
    ch = $fgetc(fd);
    while (ch >= 0) begin
      mem_write8(addr + longint'(count), ch[7:0]);
      count++;
      ch = $fgetc(fd);
    end
    $fclose(fd);
    return count;
  endfunction

  // Pick the response code of a new transaction
  function automatic logic [1:0] pick_resp(longint unsigned addr, bit is_write, int unsigned id);
    logic [1:0] resp;
    resp = 2'b00;
    if (err_range_en && addr + 63 >= err_lo && addr <= err_hi &&
        (is_write ? err_range_write_ids[id] : err_range_read_ids[id])) begin
      resp = err_range_resp;
      if (err_range_once) err_range_en = 0;
    end
    if (!is_write && err_nth_read != 0 && reads_accepted == err_nth_read) resp = err_nth_resp;
    if (is_write && err_nth_write != 0 && writes_accepted == err_nth_write) resp = err_nth_resp;
    return resp;
  endfunction

  // Match one word of a burst against the armed word error, and disarm on a hit
  function automatic bit word_error(longint unsigned burst, longint unsigned address,
                                    logic [63:0] head, bit is_write, int unsigned id);
    if (!err_word_en || address < err_word_lo || address > err_word_hi ||
        !(is_write ? err_word_write_ids[id] : err_word_read_ids[id]) ||
        (head & err_word_mask) != (err_word_value & err_word_mask))
      return 0;
    err_word_en = 0;
    err_word_hits++;
    err_word_hit_write = is_write;
    err_word_hit_id = id;
    err_word_hit_burst = burst;
    err_word_hit_address = address;
    err_word_hit_head = head;
    return 1;
  endfunction

  function automatic bit read_word_error(longint unsigned addr, int unsigned beats,
                                         int unsigned id);
    for (int unsigned w = 0; w < beats * BEAT_BYTES / WORD_BYTES; w++) begin
      longint unsigned address;
      address = addr + longint'(w * WORD_BYTES);
      if (word_error(addr, address, mem_read64(address), 0, id)) return 1;
    end
    return 0;
  endfunction

  // Only words whose first eight bytes are all written take part
  function automatic bit write_word_error(txn_t aw, int unsigned id);
    for (int unsigned b = 0; b < aw.beats && b < w_queue.size(); b++) begin
      for (int unsigned w = 0; w < BEAT_BYTES / WORD_BYTES; w++) begin
        if (w_queue[b].strb[w*WORD_BYTES+:8] == 8'hFF &&
            word_error(aw.addr, aw.addr + longint'(b * BEAT_BYTES + w * WORD_BYTES),
                       w_queue[b].data[w*WORD_BYTES*8+:64], 1, id))
          return 1;
      end
    end
    return 0;
  endfunction

  function automatic longint unsigned pick_latency();
    int unsigned span;
    span = (lat_max > lat_min) ? lat_max - lat_min + 1 : 1;
    return longint'(lat_min + ($urandom % span));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Check the burst form every client of this project uses
  function automatic void check_burst(string name, longint unsigned addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != 8'd1 || size != 3'd5 || burst != 2'b01 || addr[5:0] != 0) begin
      $error("%s: burst addr=0x%0h len=%0d size=%0d burst=%0d is not a 64-byte INCR pair", name,
             addr, len, size, burst);
      protocol_errors++;
    end
  endfunction

  function automatic void clear_state();
    for (int i = 0; i < NUM_IDS; i++) begin
      rd_queue[i].delete();
      b_queue[i].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    r_busy = 0;
    for (int i = 0; i < NUM_IDS; i++) beat_of[i] = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
  endfunction

  // Apply one complete write burst
  function automatic void commit_write(txn_t aw);
    wbeat_t beat;
    for (int unsigned b = 0; b < aw.beats; b++) begin
      beat = w_queue.pop_front();
      if (beat.last != (b == aw.beats - 1)) begin
        $error("write 0x%0h: WLAST on beat %0d is %0b", aw.addr, b, beat.last);
        protocol_errors++;
      end
      if (aw.resp == 2'b00) begin
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (beat.strb[i]) mem_write8(aw.addr + longint'(b * BEAT_BYTES + i), beat.data[8*i+:8]);
        end
      end
    end
    writes_done++;
  endfunction

  always @(posedge clk) begin
    txn_t txn;
    int unsigned ready_ids[$];
    cycle++;
    if (!rst_n) begin
      clear_state();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin

      // Accept read addresses
      if (arvalid && arready) begin
        reads_accepted++;
        check_burst("read", longint'(araddr), arlen, arsize, arburst);
        txn.addr  = longint'(araddr);
        txn.beats = int'(arlen) + 1;
        txn.due   = cycle + pick_latency() + longint'(r_delay[arid]);
        // Draw only for a spread ID, so that other runs keep their random sequence
        if (r_delay_span[arid] != 0) txn.due += longint'($urandom % (r_delay_span[arid] + 1));
        txn.resp  = pick_resp(txn.addr, 0, int'(arid));
        if (read_word_error(txn.addr, txn.beats, int'(arid))) begin
          txn.resp = err_word_resp;
          txn.due += longint'(err_word_delay);
        end
        rd_queue[arid].push_back(txn);
        rd_outstanding++;
        if (rd_outstanding > max_reads_outstanding) max_reads_outstanding = rd_outstanding;
      end
      arready <= chance(ready_pct);

      // Accept write addresses and data
      if (awvalid && awready) begin
        writes_accepted++;
        check_burst("write", longint'(awaddr), awlen, awsize, awburst);
        txn.addr  = longint'(awaddr);
        txn.beats = int'(awlen) + 1;
        txn.due   = 0;
        txn.resp  = pick_resp(txn.addr, 1, int'(awid));
        // The ID rides in the low bits of due until the burst is complete
        txn.due   = longint'(awid);
        aw_queue.push_back(txn);
        wr_outstanding++;
        if (wr_outstanding > max_writes_outstanding) max_writes_outstanding = wr_outstanding;
      end
      if (wvalid && wready) begin
        w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
      end
      awready <= chance(aw_ready_pct >= 0 ? aw_ready_pct : ready_pct);
      wready  <= chance(w_ready_pct >= 0 ? w_ready_pct : ready_pct);

      // Commit writes whose data is complete
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        int unsigned id;
        longint unsigned extra;
        txn = aw_queue.pop_front();
        id  = int'(txn.due);
        extra = 0;
        if (write_word_error(txn, id)) begin
          txn.resp = err_word_resp;
          extra = longint'(err_word_delay);
        end
        commit_write(txn);
        // A fixed latency draws nothing, so it leaves the random sequence of other knobs alone
        if (b_latency >= 0) txn.due = cycle + longint'(b_latency) + longint'(b_delay[id]) + extra;
        else txn.due = cycle + pick_latency() + longint'(b_delay[id]) + extra;
        b_queue[id].push_back(txn);
      end

      // Write responses, in order within an ID and in any order across IDs
      if (bvalid && bready) begin
        void'(b_queue[bid].pop_front());
        wr_outstanding--;
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        ready_ids.delete();
        for (int i = 0; i < NUM_IDS; i++) begin
          if (b_queue[i].size() > 0 && b_queue[i][0].due <= cycle) ready_ids.push_back(i);
        end
        if (ready_ids.size() > 0 && chance(b_valid_pct >= 0 ? b_valid_pct : valid_pct)) begin
          int unsigned pick;
          pick = ready_ids[$urandom%ready_ids.size()];
          bvalid <= 1'b1;
          bid <= ID_W'(pick);
          bresp <= b_queue[pick][0].resp;
          if (b_queue[pick][0].resp != 2'b00) error_responses++;
        end
      end

      // Read data in order within an ID; bursts of different IDs may interleave
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        beat_of[r_id]++;
        if (beat_of[r_id] == rd_queue[r_id][0].beats) begin
          void'(rd_queue[r_id].pop_front());
          rd_outstanding--;
          beat_of[r_id] = 0;
          r_busy = 0;
        end
      end
      if (!rvalid || rready) begin
        if (!r_busy || chance(interleave_pct)) begin
          ready_ids.delete();
          for (int i = 0; i < NUM_IDS; i++) begin
            if (rd_queue[i].size() > 0 && rd_queue[i][0].due <= cycle) ready_ids.push_back(i);
          end
          if (ready_ids.size() > 0) begin
            r_id   = ready_ids[$urandom%ready_ids.size()];
            r_busy = 1;
          end
        end
        if (r_busy && chance(valid_pct)) begin
          logic [DATA_W-1:0] data;
          txn = rd_queue[r_id][0];
          if (beat_of[r_id] == 0 && txn.resp != 2'b00) error_responses++;
          for (int i = 0; i < BEAT_BYTES; i++) begin
            data[8*i+:8] = (txn.resp == 2'b00) ?
                mem_read8(txn.addr + longint'(beat_of[r_id] * BEAT_BYTES + i)) : 8'hEE;
          end
          rvalid <= 1'b1;
          rid <= ID_W'(r_id);
          rdata <= data;
          rresp <= txn.resp;
          rlast <= (beat_of[r_id] == txn.beats - 1);
        end
      end
    end
  end

endmodule
