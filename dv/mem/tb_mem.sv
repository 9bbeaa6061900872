// Memory port testbench
module tb_mem;
  import ntv_pkg::*;

  localparam longint unsigned READ_BASE = 64'h10_0000_0000;
  localparam longint unsigned IBUF_BASE = 64'h20_0000_0000;
  localparam longint unsigned DPB_BASE = 64'h30_0000_0000;
  localparam longint unsigned CPL_BASE = 64'h40_0000_0000;
  localparam longint unsigned BAD_ADDR = 64'h50_0000_0000;
  localparam int unsigned READ_AREA_BYTES = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_rst_n = 1'b0;

  always #1 clk = ~clk;

  // AXI wires
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  axi_id_t awid, bid, arid, rid;
  addr_t awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  beat_t wdata, rdata;
  strb_t wstrb;

  ntv_mem_rd_if rd_port[NUM_RD_CLIENTS] ();
  ntv_mem_wr_if wr_port[NUM_WR_CLIENTS] ();
  ntv_ctxtab_if ctxtab ();
  ntv_memstat_if memstat ();

  ntv_mem u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .host_cmd_rd(rd_port[RD_HOST_CMD]),
      .host_dma_rd(rd_port[RD_HOST_DMA]),
      .nal_rd(rd_port[RD_NAL_PS]),
      .bectl_rd(rd_port[RD_BECTL_REC]),
      .mvp_rd(rd_port[RD_MVP_COL]),
      .refc_rd(rd_port[RD_REFC]),
      .host_cpl_wr(wr_port[WR_HOST_CPL]),
      .nal_wr(wr_port[WR_NAL_PS]),
      .mbsyn_wr(wr_port[WR_MBSYN_REC]),
      .mvp_wr(wr_port[WR_MVP_MOTION]),
      .dbf_wr(wr_port[WR_DBF_PIXEL]),
      .dpb_wr(wr_port[WR_DPB_DESC]),
      .ctxtab(ctxtab),
      .memstat(memstat)
  );

  ntv_axi_mem_bfm #(
      .SEED(7)
  ) u_axi_mem (
      .clk(clk),
      .rst_n(mem_rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast)
  );

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd
    mem_rd_client #(
        .CLIENT(c)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .port (rd_port[c])
    );
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr
    mem_wr_client #(
        .CLIENT(c)
    ) u_client (
        .clk  (clk),
        .rst_n(rst_n),
        .port (wr_port[c])
    );
  end

  // Context buffers
  always_comb begin
    for (int k = 0; k < NUM_CTX; k++) begin
      ctxtab.entry[k].open = 1'b1;
      ctxtab.entry[k].ibuf_base = addr_t'(IBUF_BASE + longint'(k) * 64'h10_0000);
      ctxtab.entry[k].ibuf_bytes = 32'h5_0000;
      ctxtab.entry[k].dpb_base = addr_t'(DPB_BASE + longint'(k) * 64'h10_0000);
      ctxtab.entry[k].slots = 7'd4;
      ctxtab.entry[k].slot_bytes = 32'h4000;
    end
    ctxtab.cpl_base  = addr_t'(CPL_BASE);
    ctxtab.cpl_bytes = 32'h1000;
  end

  logic hold = 1'b0;
  assign memstat.hold = hold;

  // Bookkeeping
  int unsigned failures = 0;
  int unsigned checks = 0;
  bit [NUM_JOBS-1:0] reported_jobs = '0;
  int unsigned host_reports = 0;
  int unsigned guard_pulses = 0;
  bit busy_check_on = 1;
  string test_case;

  always @(posedge clk) begin
    if (rst_n && memstat.err_valid) begin
      if (memstat.err_host) host_reports++;
      else reported_jobs[memstat.err_job] = 1'b1;
    end
    if (rst_n && memstat.guard_fault) guard_pulses++;
  end

  // A job with a transaction in flight must show busy
  always @(negedge clk) begin
    if (rst_n && busy_check_on) begin
      for (int c = 1; c < NUM_RD_CLIENTS; c++) begin
        if (rd_pending(c) > 0 && !memstat.job_busy[c]) begin
          $error("job %0d has reads outstanding but is not busy", c);
          failures++;
        end
      end
      for (int c = 1; c < NUM_WR_CLIENTS; c++) begin
        if (wr_pending(c) > 0 && !memstat.job_busy[wr_job(c)]) begin
          $error("job %0d has writes outstanding but is not busy", wr_job(c));
          failures++;
        end
      end
    end
  end

  // A job stays busy while its error waits for its report, and during the report cycle
  bit report_check_on = 0;
  int unsigned report_mark[NUM_RD_CLIENTS];
  int unsigned retired_waits = 0;

  always @(negedge clk) begin
    if (rst_n && report_check_on) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (j != 3 && j != 4 && memstat.job_busy[j]) begin
          $error("job %0d is busy with nothing issued", j);
          failures++;
        end
      end
      if (memstat.err_valid && !memstat.err_host && !memstat.job_busy[memstat.err_job]) begin
        $error("job %0d is not busy in its report cycle", memstat.err_job);
        failures++;
      end
      for (int j = 3; j <= 4; j++) begin
        if (rd_err_bursts(j) != report_mark[j]) begin
          if (!memstat.job_busy[j]) begin
            $error("job %0d is not busy while its error report waits", j);
            failures++;
          end
          if (rd_outstanding(j) == 0) retired_waits++;
        end
      end
      if (memstat.err_valid && !memstat.err_host && memstat.err_job inside {3, 4}) begin
        report_mark[memstat.err_job] = rd_err_bursts(int'(memstat.err_job));
      end
    end
  end

  function automatic int unsigned rd_err_bursts(int c);
    return (c == 3) ? g_rd[3].u_client.err_bursts : g_rd[4].u_client.err_bursts;
  endfunction

  function automatic int unsigned rd_outstanding(int c);
    return (c == 3) ? g_rd[3].u_client.outstanding() : g_rd[4].u_client.outstanding();
  endfunction

  function automatic int unsigned rd_pending(int c);
    case (c)
      0: return g_rd[0].u_client.pending.size();
      1: return g_rd[1].u_client.pending.size();
      2: return g_rd[2].u_client.pending.size();
      3: return g_rd[3].u_client.pending.size();
      4: return g_rd[4].u_client.pending.size();
      default: return g_rd[5].u_client.pending.size();
    endcase
  endfunction

  function automatic int unsigned wr_pending(int c);
    case (c)
      0: return g_wr[0].u_client.pending.size();
      1: return g_wr[1].u_client.pending.size();
      2: return g_wr[2].u_client.pending.size();
      3: return g_wr[3].u_client.pending.size();
      4: return g_wr[4].u_client.pending.size();
      default: return g_wr[5].u_client.pending.size();
    endcase
  endfunction

  function automatic int unsigned wr_job(int c);
    int fixed;
    case (c)
      0: fixed = g_wr[0].u_client.job_fixed;
      1: fixed = g_wr[1].u_client.job_fixed;
      2: fixed = g_wr[2].u_client.job_fixed;
      3: fixed = g_wr[3].u_client.job_fixed;
      4: fixed = g_wr[4].u_client.job_fixed;
      default: fixed = g_wr[5].u_client.job_fixed;
    endcase
    return (fixed < 0) ? 8 + c : fixed;
  endfunction

  // Client views by index
  function automatic int unsigned rd_ctx_pending(int c, ctx_t ctx);
    case (c)
      0: return g_rd[0].u_client.ctx_pending(ctx);
      1: return g_rd[1].u_client.ctx_pending(ctx);
      2: return g_rd[2].u_client.ctx_pending(ctx);
      3: return g_rd[3].u_client.ctx_pending(ctx);
      4: return g_rd[4].u_client.ctx_pending(ctx);
      default: return g_rd[5].u_client.ctx_pending(ctx);
    endcase
  endfunction

  function automatic int unsigned wr_ctx_pending(int c, ctx_t ctx);
    case (c)
      0: return g_wr[0].u_client.ctx_pending(ctx);
      1: return g_wr[1].u_client.ctx_pending(ctx);
      2: return g_wr[2].u_client.ctx_pending(ctx);
      3: return g_wr[3].u_client.ctx_pending(ctx);
      4: return g_wr[4].u_client.ctx_pending(ctx);
      default: return g_wr[5].u_client.ctx_pending(ctx);
    endcase
  endfunction

  function automatic bit rd_answering(int c, output ctx_t ctx, output job_t job, output bit err);
    case (c)
      0: return g_rd[0].u_client.answering(ctx, job, err);
      1: return g_rd[1].u_client.answering(ctx, job, err);
      2: return g_rd[2].u_client.answering(ctx, job, err);
      3: return g_rd[3].u_client.answering(ctx, job, err);
      4: return g_rd[4].u_client.answering(ctx, job, err);
      default: return g_rd[5].u_client.answering(ctx, job, err);
    endcase
  endfunction

  function automatic bit wr_answering(int c, output ctx_t ctx, output job_t job, output bit err,
                                      output bit bad);
    case (c)
      0: return g_wr[0].u_client.answering(ctx, job, err, bad);
      1: return g_wr[1].u_client.answering(ctx, job, err, bad);
      2: return g_wr[2].u_client.answering(ctx, job, err, bad);
      3: return g_wr[3].u_client.answering(ctx, job, err, bad);
      4: return g_wr[4].u_client.answering(ctx, job, err, bad);
      default: return g_wr[5].u_client.answering(ctx, job, err, bad);
    endcase
  endfunction

  // Give every client one context and every write client a job. A job then belongs to one
  // context, and a write client that takes the job of a read client takes its context too.
  int job_ctx[NUM_JOBS];

  task automatic fix_contexts(input int rd_ctx[NUM_RD_CLIENTS], input int wr_ctx[NUM_WR_CLIENTS],
                              input int wr_jobs[NUM_WR_CLIENTS]);
    g_rd[0].u_client.ctx_fixed = rd_ctx[0];
    g_rd[1].u_client.ctx_fixed = rd_ctx[1];
    g_rd[2].u_client.ctx_fixed = rd_ctx[2];
    g_rd[3].u_client.ctx_fixed = rd_ctx[3];
    g_rd[4].u_client.ctx_fixed = rd_ctx[4];
    g_rd[5].u_client.ctx_fixed = rd_ctx[5];
    g_wr[0].u_client.ctx_fixed = wr_ctx[0];
    g_wr[1].u_client.ctx_fixed = wr_ctx[1];
    g_wr[2].u_client.ctx_fixed = wr_ctx[2];
    g_wr[3].u_client.ctx_fixed = wr_ctx[3];
    g_wr[4].u_client.ctx_fixed = wr_ctx[4];
    g_wr[5].u_client.ctx_fixed = wr_ctx[5];
    g_wr[0].u_client.job_fixed = wr_jobs[0];
    g_wr[1].u_client.job_fixed = wr_jobs[1];
    g_wr[2].u_client.job_fixed = wr_jobs[2];
    g_wr[3].u_client.job_fixed = wr_jobs[3];
    g_wr[4].u_client.job_fixed = wr_jobs[4];
    g_wr[5].u_client.job_fixed = wr_jobs[5];
    for (int j = 0; j < NUM_JOBS; j++) job_ctx[j] = -1;
    for (int c = 1; c < NUM_RD_CLIENTS; c++) job_ctx[c] = rd_ctx[c];
    for (int c = 1; c < NUM_WR_CLIENTS; c++) begin
      if (job_ctx[wr_job(c)] >= 0 && job_ctx[wr_job(c)] != wr_ctx[c]) begin
        $error("write client %0d: job %0d already belongs to context %0d", c, wr_job(c),
               job_ctx[wr_job(c)]);
        failures++;
      end
      job_ctx[wr_job(c)] = wr_ctx[c];
    end
  endtask

  // Request views by client
  logic [NUM_RD_CLIENTS-1:0] rd_offer;
  logic [NUM_RD_CLIENTS-1:0] rd_taken;
  ctx_t [NUM_RD_CLIENTS-1:0] rd_offer_ctx;
  job_t [NUM_RD_CLIENTS-1:0] rd_offer_job;
  logic [NUM_WR_CLIENTS-1:0] wr_offer;
  logic [NUM_WR_CLIENTS-1:0] wr_taken;
  ctx_t [NUM_WR_CLIENTS-1:0] wr_offer_ctx;
  job_t [NUM_WR_CLIENTS-1:0] wr_offer_job;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_view
    assign rd_offer[c] = rd_port[c].req_valid;
    assign rd_taken[c] = rd_port[c].req_ready;
    assign rd_offer_ctx[c] = rd_port[c].req_ctx;
    assign rd_offer_job[c] = rd_port[c].req_job;
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_view
    assign wr_offer[c] = wr_port[c].req_valid;
    assign wr_taken[c] = wr_port[c].req_ready;
    assign wr_offer_ctx[c] = wr_port[c].req_ctx;
    assign wr_offer_job[c] = wr_port[c].req_job;
  end

  // A request that a client other than command fetch and completion writes offers in one cycle
  // keeps its context and job busy in the next, whether it still waits then or has been taken.
  // Count the cycles in which the watched client waits with its request.
  bit offer_check_on = 0;
  int unsigned offer_failures = 0;
  int unsigned offer_waits = 0;
  bit watch_write = 0;
  int unsigned watch_client = 0;
  logic [NUM_RD_CLIENTS-1:0] rd_offer_last = '0;
  ctx_t [NUM_RD_CLIENTS-1:0] rd_ctx_last;
  job_t [NUM_RD_CLIENTS-1:0] rd_job_last;
  logic [NUM_WR_CLIENTS-1:0] wr_offer_last = '0;
  ctx_t [NUM_WR_CLIENTS-1:0] wr_ctx_last;
  job_t [NUM_WR_CLIENTS-1:0] wr_job_last;

  task automatic offer_fail(input string what);
    offer_failures++;
    if (offer_failures <= 10) $display("  FAIL cycle %0d: %s", u_axi_mem.cycle, what);
  endtask

  always @(negedge clk) begin
    if (!rst_n || !offer_check_on) begin
      rd_offer_last = '0;
      wr_offer_last = '0;
    end else begin
      for (int c = 1; c < NUM_RD_CLIENTS; c++) begin
        if (rd_offer_last[c] && !(memstat.ctx_busy[rd_ctx_last[c]] &&
                                  memstat.job_busy[rd_job_last[c]])) begin
          offer_fail($sformatf(
                     "read client %0d offered context %0d, job %0d, now ctx_busy %0b job_busy %0b",
                     c,
                     rd_ctx_last[c],
                     rd_job_last[c],
                     memstat.ctx_busy[rd_ctx_last[c]],
                     memstat.job_busy[rd_job_last[c]]
                     ));
        end
      end
      for (int c = 1; c < NUM_WR_CLIENTS; c++) begin
        if (wr_offer_last[c] && !(memstat.ctx_busy[wr_ctx_last[c]] &&
                                  memstat.job_busy[wr_job_last[c]])) begin
          offer_fail($sformatf(
                     "write client %0d offered context %0d, job %0d, now ctx_busy %0b job_busy %0b",
                     c,
                     wr_ctx_last[c],
                     wr_job_last[c],
                     memstat.ctx_busy[wr_ctx_last[c]],
                     memstat.job_busy[wr_job_last[c]]
                     ));
        end
      end
      if (watch_write ? (wr_offer[watch_client] && !wr_taken[watch_client]) :
          (rd_offer[watch_client] && !rd_taken[watch_client])) begin
        offer_waits++;
      end
      rd_offer_last = rd_offer;
      rd_ctx_last   = rd_offer_ctx;
      rd_job_last   = rd_offer_job;
      wr_offer_last = wr_offer;
      wr_ctx_last   = wr_offer_ctx;
      wr_job_last   = wr_offer_job;
    end
  end

  // Status against the client view. A context or job is busy while it has a transaction taken
  // and not yet answered to its client, while an error answered to a client waits for its
  // report, and in the report cycle. The port is not idle while any transaction is outstanding.
  bit status_check_on = 0;
  int unsigned status_failures = 0;
  bit [NUM_JOBS-1:0] report_owed = '0;
  int unsigned target_ctx = 5;
  int unsigned target_lasts = 0;
  int unsigned target_last_errors = 0;
  int unsigned target_last_drops = 0;
  int unsigned target_report_waits = 0;
  int unsigned target_reports = 0;
  int unsigned target_reports_in_traffic = 0;
  int unsigned target_quiet_in_traffic = 0;
  bit target_timing = 0;
  job_t target_timed_job;
  longint unsigned target_answer_cycle;
  longint unsigned report_delay_min = 0;
  longint unsigned report_delay_max = 0;

  task automatic status_fail(input string what);
    status_failures++;
    if (status_failures <= 10) $display("  FAIL cycle %0d: %s", u_axi_mem.cycle, what);
  endtask

  always @(negedge clk) begin
    int unsigned ctx_out[NUM_CTX];
    int unsigned job_out[NUM_JOBS];
    int unsigned total;
    bit [NUM_CTX-1:0] ctx_need;
    bit [NUM_CTX-1:0] ctx_owed;
    bit [NUM_JOBS-1:0] job_need;
    bit report;
    ctx_t answer_ctx;
    job_t answer_job;
    bit answer_err;
    bit answer_bad;
    if (rst_n && status_check_on) begin

      // Count what the clients wait for
      total = 0;
      for (int c = 0; c < NUM_RD_CLIENTS; c++) total += rd_pending(c);
      for (int c = 0; c < NUM_WR_CLIENTS; c++) total += wr_pending(c);
      for (int k = 0; k < NUM_CTX; k++) begin
        ctx_out[k] = 0;
        for (int c = 1; c < NUM_RD_CLIENTS; c++) ctx_out[k] += rd_ctx_pending(c, ctx_t'(k));
        for (int c = 1; c < NUM_WR_CLIENTS; c++) ctx_out[k] += wr_ctx_pending(c, ctx_t'(k));
      end
      for (int j = 0; j < NUM_JOBS; j++) job_out[j] = 0;
      for (int c = 1; c < NUM_RD_CLIENTS; c++) job_out[c] = rd_pending(c);
      for (int c = 1; c < NUM_WR_CLIENTS; c++) job_out[wr_job(c)] += wr_pending(c);

      // Work out which contexts and jobs must be busy
      report   = memstat.err_valid && !memstat.err_host;
      ctx_need = '0;
      ctx_owed = '0;
      job_need = '0;
      for (int k = 0; k < NUM_CTX; k++) ctx_need[k] = (ctx_out[k] != 0);
      for (int j = 0; j < NUM_JOBS; j++) begin
        job_need[j] = (job_out[j] != 0) || report_owed[j];
        if (report_owed[j] && job_ctx[j] >= 0) ctx_owed[job_ctx[j]] = 1'b1;
      end
      ctx_need = ctx_need | ctx_owed;
      if (report) begin
        job_need[memstat.err_job] = 1'b1;
        if (job_ctx[memstat.err_job] < 0) begin
          status_fail($sformatf("report of job %0d, which has no context", memstat.err_job));
        end else begin
          ctx_need[job_ctx[memstat.err_job]] = 1'b1;
          if (int'(memstat.err_ctx) != job_ctx[memstat.err_job]) begin
            status_fail($sformatf(
                        "report of job %0d names context %0d, not %0d",
                        memstat.err_job,
                        memstat.err_ctx,
                        job_ctx[memstat.err_job]
                        ));
          end
        end
      end

      // Compare
      for (int k = 0; k < NUM_CTX; k++) begin
        if (ctx_need[k] && !memstat.ctx_busy[k]) begin
          status_fail($sformatf(
                      "context %0d is not busy (%0d outstanding, report owed %0b, report cycle %0b)",
                      k,
                      ctx_out[k],
                      ctx_owed[k],
                      report && job_ctx[memstat.err_job] == k
                      ));
        end
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (job_need[j] && !memstat.job_busy[j]) begin
          status_fail($sformatf(
                      "job %0d is not busy (%0d outstanding, report owed %0b)",
                      j,
                      job_out[j],
                      report_owed[j]
                      ));
        end
      end
      if (total != 0 && memstat.idle) begin
        status_fail($sformatf("idle with %0d transactions outstanding", total));
      end

      // Record what happened to the target context
      if (ctx_out[target_ctx] == 0 && ctx_need[target_ctx]) target_report_waits++;
      if (report && target_timing && memstat.err_job == target_timed_job) begin
        longint unsigned delay;
        delay = u_axi_mem.cycle - target_answer_cycle;
        if (report_delay_max == 0 || delay < report_delay_min) report_delay_min = delay;
        if (delay > report_delay_max) report_delay_max = delay;
        target_timing = 0;
      end
      if (report && job_ctx[memstat.err_job] == int'(target_ctx)) begin
        target_reports++;
        if (total != 0) target_reports_in_traffic++;
      end
      if (target_lasts != 0 && !memstat.ctx_busy[target_ctx] && !memstat.idle) begin
        target_quiet_in_traffic++;
      end

      // Clear the job just reported, then note the errors answered in this cycle. Time the
      // report of a last error of the target that no earlier error of its job shares.
      if (report) report_owed[memstat.err_job] = 1'b0;
      for (int c = 1; c < NUM_RD_CLIENTS; c++) begin
        if (rd_answering(c, answer_ctx, answer_job, answer_err)) begin
          if (answer_ctx == ctx_t'(target_ctx) && ctx_out[target_ctx] == 1) begin
            target_lasts++;
            if (answer_err) target_last_errors++;
            if (answer_err && !report_owed[answer_job]) begin
              target_timing = 1;
              target_timed_job = answer_job;
              target_answer_cycle = u_axi_mem.cycle;
            end
          end
          if (answer_err) report_owed[answer_job] = 1'b1;
        end
      end
      for (int c = 1; c < NUM_WR_CLIENTS; c++) begin
        if (wr_answering(c, answer_ctx, answer_job, answer_err, answer_bad)) begin
          if (answer_ctx == ctx_t'(target_ctx) && ctx_out[target_ctx] == 1) begin
            target_lasts++;
            if (answer_err && !answer_bad) target_last_errors++;
            if (answer_bad) target_last_drops++;
            if (answer_err && !answer_bad && !report_owed[answer_job]) begin
              target_timing = 1;
              target_timed_job = answer_job;
              target_answer_cycle = u_axi_mem.cycle;
            end
          end
          if (answer_err && !answer_bad) report_owed[answer_job] = 1'b1;
        end
      end
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("  FAIL %s", what);
    end
  endtask

  // Client controls
  task automatic set_clients(input bit on);
    g_rd[0].u_client.enable = on;
    g_rd[1].u_client.enable = on;
    g_rd[2].u_client.enable = on;
    g_rd[3].u_client.enable = on;
    g_rd[4].u_client.enable = on;
    g_rd[5].u_client.enable = on;
    g_wr[0].u_client.enable = on;
    g_wr[1].u_client.enable = on;
    g_wr[2].u_client.enable = on;
    g_wr[3].u_client.enable = on;
    g_wr[4].u_client.enable = on;
    g_wr[5].u_client.enable = on;
  endtask

  function automatic int unsigned total_outstanding();
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) sum += rd_pending(c);
    for (int c = 0; c < NUM_WR_CLIENTS; c++) sum += wr_pending(c);
    sum += g_rd[0].u_client.port.req_valid + g_rd[1].u_client.port.req_valid +
        g_rd[2].u_client.port.req_valid + g_rd[3].u_client.port.req_valid +
        g_rd[4].u_client.port.req_valid + g_rd[5].u_client.port.req_valid;
    sum += g_wr[0].u_client.port.req_valid + g_wr[1].u_client.port.req_valid +
        g_wr[2].u_client.port.req_valid + g_wr[3].u_client.port.req_valid +
        g_wr[4].u_client.port.req_valid + g_wr[5].u_client.port.req_valid;
    return sum;
  endfunction

  task automatic drain(input string phase);
    int unsigned waited;
    set_clients(0);
    waited = 0;
    while ((total_outstanding() != 0 || !memstat.idle) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    check(total_outstanding() == 0, {phase, ": every client got its responses"});
    check(memstat.idle == 1'b1, {phase, ": memory port reports idle"});
    check(memstat.job_busy == '0 && memstat.ctx_busy == '0, {phase, ": no job or context busy"});
  endtask

  task automatic run_traffic(input int unsigned cycles);
    set_clients(1);
    repeat (cycles) @(posedge clk);
  endtask

  // Load the read pattern and set up the client areas
  task automatic setup_areas();
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      longint unsigned base;
      base = READ_BASE + longint'(c) * READ_AREA_BYTES;
      for (int i = 0; i < READ_AREA_BYTES; i++) begin
        u_axi_mem.mem_write8(base + longint'(i), mem_pattern(base + longint'(i)));
      end
    end
    g_rd[0].u_client.area_base = READ_BASE + 0 * READ_AREA_BYTES;
    g_rd[1].u_client.area_base = READ_BASE + 1 * READ_AREA_BYTES;
    g_rd[2].u_client.area_base = READ_BASE + 2 * READ_AREA_BYTES;
    g_rd[3].u_client.area_base = READ_BASE + 3 * READ_AREA_BYTES;
    g_rd[4].u_client.area_base = READ_BASE + 4 * READ_AREA_BYTES;
    g_rd[5].u_client.area_base = READ_BASE + 5 * READ_AREA_BYTES;
    g_rd[5].u_client.max_outstanding = 40;
    g_rd[5].u_client.gap_pct = 0;
    for (int k = 0; k < NUM_CTX; k++) begin
      g_wr[0].u_client.area_base[k] = CPL_BASE;
      g_wr[1].u_client.area_base[k] = IBUF_BASE + longint'(k) * 64'h10_0000 + 64'h1_0000;
      g_wr[2].u_client.area_base[k] = IBUF_BASE + longint'(k) * 64'h10_0000 + 64'h4_F800;
      g_wr[3].u_client.area_base[k] = DPB_BASE + longint'(k) * 64'h10_0000;
      g_wr[4].u_client.area_base[k] = DPB_BASE + longint'(k) * 64'h10_0000 + 64'h4000;
      g_wr[5].u_client.area_base[k] = DPB_BASE + longint'(k) * 64'h10_0000 + 64'hF800;
    end
    u_axi_mem.mem_fill(BAD_ADDR, 64, 8'hCC);
  endtask

  // Compare every written byte with the model memory
  task automatic check_memory(input string phase);
    int unsigned bad;
    longint unsigned addr;
    bad = 0;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      case (c)
        0:
        foreach (g_wr[0].u_client.shadow[a])
        if (u_axi_mem.mem_read8(a) != g_wr[0].u_client.shadow[a]) bad++;
        1:
        foreach (g_wr[1].u_client.shadow[a])
        if (u_axi_mem.mem_read8(a) != g_wr[1].u_client.shadow[a]) bad++;
        2:
        foreach (g_wr[2].u_client.shadow[a])
        if (u_axi_mem.mem_read8(a) != g_wr[2].u_client.shadow[a]) bad++;
        3:
        foreach (g_wr[3].u_client.shadow[a])
        if (u_axi_mem.mem_read8(a) != g_wr[3].u_client.shadow[a]) bad++;
        4:
        foreach (g_wr[4].u_client.shadow[a])
        if (u_axi_mem.mem_read8(a) != g_wr[4].u_client.shadow[a]) bad++;
        default:
        foreach (g_wr[5].u_client.shadow[a])
        if (u_axi_mem.mem_read8(a) != g_wr[5].u_client.shadow[a]) bad++;
      endcase
    end
    addr = BAD_ADDR;
    check(bad == 0, $sformatf("%s: written bytes match (%0d differ)", phase, bad));
    check(u_axi_mem.mem_read8(addr) == 8'hCC, {phase, ": planted write never reached memory"});
  endtask

  // Client-side results
  task automatic check_clients(input string phase);
    int unsigned mismatches;
    int unsigned client_errors;
    bit [NUM_JOBS-1:0] err_jobs;
    bit host_err;
    mismatches = g_rd[0].u_client.mismatches + g_rd[1].u_client.mismatches +
        g_rd[2].u_client.mismatches + g_rd[3].u_client.mismatches +
        g_rd[4].u_client.mismatches + g_rd[5].u_client.mismatches;
    client_errors = g_rd[0].u_client.errors + g_rd[1].u_client.errors +
        g_rd[2].u_client.errors + g_rd[3].u_client.errors + g_rd[4].u_client.errors +
        g_rd[5].u_client.errors + g_wr[0].u_client.errors + g_wr[1].u_client.errors +
        g_wr[2].u_client.errors + g_wr[3].u_client.errors + g_wr[4].u_client.errors +
        g_wr[5].u_client.errors;
    err_jobs = g_rd[1].u_client.err_jobs | g_rd[2].u_client.err_jobs |
        g_rd[3].u_client.err_jobs | g_rd[4].u_client.err_jobs | g_rd[5].u_client.err_jobs |
        g_wr[1].u_client.err_jobs | g_wr[2].u_client.err_jobs | g_wr[3].u_client.err_jobs |
        g_wr[4].u_client.err_jobs | g_wr[5].u_client.err_jobs;
    host_err = (g_rd[0].u_client.err_bursts + g_wr[0].u_client.err_bursts) != 0;
    check(mismatches == 0, $sformatf(
          "%s: read data matches memory (%0d bytes differ)", phase, mismatches));
    check(client_errors == 0, {phase, ": responses arrive in request order"});
    check(err_jobs == reported_jobs, $sformatf(
          "%s: error reports name the failing jobs (saw %h, reported %h)",
          phase,
          err_jobs,
          reported_jobs
          ));
    check(host_err == (host_reports != 0), $sformatf(
          "%s: host errors reported (%0d)", phase, host_reports));
    check(u_axi_mem.protocol_errors == 0, {phase, ": bursts are 64-byte INCR pairs"});
  endtask

  task automatic do_reset(input bit with_memory);
    @(posedge clk);
    rst_n <= 1'b0;
    if (with_memory) mem_rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
  endtask

  task automatic clear_results();
    reported_jobs = '0;
    host_reports = 0;
    g_rd[0].u_client.err_jobs = '0;
    g_rd[1].u_client.err_jobs = '0;
    g_rd[2].u_client.err_jobs = '0;
    g_rd[3].u_client.err_jobs = '0;
    g_rd[4].u_client.err_jobs = '0;
    g_rd[5].u_client.err_jobs = '0;
    g_rd[0].u_client.err_bursts = 0;
    g_wr[0].u_client.err_bursts = 0;
    g_wr[1].u_client.err_jobs = '0;
    g_wr[2].u_client.err_jobs = '0;
    g_wr[3].u_client.err_jobs = '0;
    g_wr[4].u_client.err_jobs = '0;
    g_wr[5].u_client.err_jobs = '0;
  endtask

  // Requests of the watched client offered or taken and not yet answered
  function automatic int unsigned watch_outstanding();
    if (watch_write) return g_wr[WR_DPB_DESC].u_client.outstanding();
    return g_rd[RD_MVP_COL].u_client.outstanding();
  endfunction

  // Wait for the request of the watched client to be answered, then for its context and job to
  // go quiet
  task automatic settle_watch(input string phase, input int unsigned ctx, input int unsigned job);
    int unsigned waited;
    waited = 0;
    while (watch_outstanding() != 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(watch_outstanding() == 0, $sformatf(
          "%s: the waiting request was taken and answered", phase));
    waited = 0;
    while ((memstat.ctx_busy[ctx] || memstat.job_busy[job]) && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    check(!memstat.ctx_busy[ctx] && !memstat.job_busy[job], $sformatf(
          "%s: context %0d and job %0d go quiet after the answer (%0d cycles)",
          phase,
          ctx,
          job,
          waited
          ));
  endtask

  // Limited runs of the one client that serves the target context
  function automatic bit run_done(input bit is_write, input int client);
    if (!is_write) begin
      return g_rd[5].u_client.requested >= g_rd[5].u_client.request_limit &&
          g_rd[5].u_client.outstanding() == 0;
    end
    case (client)
      3: begin
        return g_wr[3].u_client.requested >= g_wr[3].u_client.request_limit &&
            g_wr[3].u_client.outstanding() == 0;
      end
      default: begin
        return g_wr[4].u_client.requested >= g_wr[4].u_client.request_limit &&
            g_wr[4].u_client.outstanding() == 0;
      end
    endcase
  endfunction

  task automatic start_run(input bit is_write, input int client, input int unsigned requests,
                           input longint unsigned base, input longint unsigned last_base);
    if (!is_write) begin
      g_rd[5].u_client.area_base = base;
      g_rd[5].u_client.last_area_base = last_base;
      g_rd[5].u_client.request_limit = requests;
      g_rd[5].u_client.requested = 0;
      g_rd[5].u_client.enable = 1;
    end else if (client == 3) begin
      g_wr[3].u_client.area_base[target_ctx] = base;
      g_wr[3].u_client.last_area_base = last_base;
      g_wr[3].u_client.request_limit = requests;
      g_wr[3].u_client.requested = 0;
      g_wr[3].u_client.enable = 1;
    end else begin
      g_wr[4].u_client.area_base[target_ctx] = base;
      g_wr[4].u_client.last_area_base = last_base;
      g_wr[4].u_client.request_limit = requests;
      g_wr[4].u_client.requested = 0;
      g_wr[4].u_client.enable = 1;
    end
  endtask

  // Wait for every answer of the run, then for the target context and job to go quiet
  task automatic settle_run(input string phase, input bit is_write, input int client,
                            input int job);
    int unsigned waited;
    repeat (20000) begin
      if (run_done(is_write, client)) break;
      @(posedge clk);
    end
    check(run_done(is_write, client), $sformatf(
          "%s: every transaction of context %0d answered", phase, target_ctx));
    waited = 0;
    while ((memstat.ctx_busy[target_ctx] || memstat.job_busy[job]) && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    $display(
        "  %s: %0d answers ended context %0d so far (%0d failed, %0d dropped), quiet after %0d",
        phase, target_lasts, target_ctx, target_last_errors, target_last_drops, waited);
    check(!memstat.ctx_busy[target_ctx] && !memstat.job_busy[job], $sformatf(
          "%s: context %0d and job %0d go quiet after their last answer and report",
          phase,
          target_ctx,
          job
          ));
  endtask

  // Results of the context cases
  task automatic check_target(input string phase, input int unsigned runs, input bit reports);
    $display("  %s: context %0d had %0d reports, %0d cycles with only a report to wait for", phase,
             target_ctx, target_reports, target_report_waits);
    $display("  %s: last reports of context %0d sent %0d to %0d cycles after their answer", phase,
             target_ctx, report_delay_min, report_delay_max);
    check(status_failures == 0, $sformatf(
          "%s: busy and idle cover every outstanding transaction and owed report (%0d misses)",
          phase,
          status_failures
          ));
    check(target_quiet_in_traffic > 0, $sformatf(
          "%s: context %0d quiet while the port is busy (%0d cycles)",
          phase,
          target_ctx,
          target_quiet_in_traffic
          ));
    check(target_last_errors + target_last_drops >= runs, $sformatf(
          "%s: the last outstanding transaction of context %0d failed in every run (%0d of %0d)",
          phase,
          target_ctx,
          target_last_errors + target_last_drops,
          runs
          ));
    if (!reports) return;
    check(report_delay_max > report_delay_min, $sformatf(
          "%s: other reports delayed some of context %0d (%0d to %0d cycles after the answer)",
          phase,
          target_ctx,
          report_delay_min,
          report_delay_max
          ));
    check(target_report_waits > 0, $sformatf(
          "%s: context %0d waited for reports with nothing outstanding (%0d cycles)",
          phase,
          target_ctx,
          target_report_waits
          ));
    check(target_reports_in_traffic > 0, $sformatf(
          "%s: reports of context %0d sent among other traffic (%0d of %0d)",
          phase,
          target_ctx,
          target_reports_in_traffic,
          target_reports
          ));
  endtask

  initial begin
    int unsigned run_seed;
    run_seed = 0;
    void'($value$plusargs("verilator+seed+%d", run_seed));
    void'($urandom(run_seed));
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "traffic";
    $display("tb_mem: case %s", test_case);
    setup_areas();
    do_reset(1);

    case (test_case)
      "traffic": begin
        $display("  random traffic with error responses on one read area and one write");
        u_axi_mem.err_range_en = 1;
        u_axi_mem.err_lo = READ_BASE + 3 * READ_AREA_BYTES;
        u_axi_mem.err_hi = READ_BASE + 3 * READ_AREA_BYTES + 1023;
        u_axi_mem.err_range_resp = AXI_RESP_DECERR;
        u_axi_mem.err_nth_write = 40;
        u_axi_mem.err_nth_resp = AXI_RESP_SLVERR;
        u_axi_mem.interleave_pct = 30;
        run_traffic(6000);
        drain("traffic");
        check_clients("traffic");
        check_memory("traffic");
        check(u_axi_mem.max_reads_outstanding > 16, $sformatf(
              "traffic: many reads in flight (%0d)", u_axi_mem.max_reads_outstanding));
        check(g_rd[5].u_client.issued > g_rd[4].u_client.issued, $sformatf(
              "traffic: ntv_refc gets the larger share (%0d against %0d)",
              g_rd[5].u_client.issued,
              g_rd[4].u_client.issued
              ));
      end

      "guard": begin
        $display("  a write outside its context is dropped and answered with an error");
        u_dut.u_mem_check.guard_expected = 1;
        run_traffic(1000);
        g_wr[2].u_client.bad_addr  = BAD_ADDR;
        g_wr[2].u_client.plant_bad = 1;
        run_traffic(1000);
        g_wr[4].u_client.bad_addr  = DPB_BASE + 64'h1_0000;
        g_wr[4].u_client.plant_bad = 1;
        run_traffic(1000);
        drain("guard");
        check_clients("guard");
        check_memory("guard");
        check(g_wr[2].u_client.dropped_seen == 1 && g_wr[4].u_client.dropped_seen == 1,
              "guard: both planted writes answered with an error");
        check(guard_pulses == 2, $sformatf("guard: two guard faults (%0d)", guard_pulses));
      end

      "hold": begin
        int unsigned accepted_at_hold;
        $display("  hold stops new transactions and the port drains to idle");
        run_traffic(1500);
        hold <= 1'b1;
        repeat (3) @(posedge clk);
        accepted_at_hold = u_axi_mem.reads_accepted + u_axi_mem.writes_accepted;
        repeat (2000) @(posedge clk);
        check(memstat.idle == 1'b1, "hold: idle while held");
        check(u_axi_mem.reads_accepted + u_axi_mem.writes_accepted <= accepted_at_hold + 8,
              "hold: no new addresses while held");
        hold <= 1'b0;
        run_traffic(1500);
        drain("hold");
        check_clients("hold");
        check_memory("hold");
      end

      "reset_drain": begin
        $display("  drain, reset the port alone, traffic from the first cycle after reset");
        run_traffic(2000);
        drain("reset_drain first");
        check_clients("reset_drain first");
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        set_clients(1);
        rst_n <= 1'b1;
        repeat (3000) @(posedge clk);
        drain("reset_drain second");
        check_clients("reset_drain second");
        check_memory("reset_drain");
      end

      "reset_mid": begin
        $display("  reset the port together with the memory model in mid-traffic");
        busy_check_on = 0;
        run_traffic(2000);
        check(total_outstanding() > 0, "reset_mid: traffic in flight at reset");
        @(posedge clk);
        rst_n <= 1'b0;
        mem_rst_n <= 1'b0;
        repeat (4) @(posedge clk);
        clear_results();
        rst_n <= 1'b1;
        mem_rst_n <= 1'b1;
        busy_check_on = 1;
        repeat (3000) @(posedge clk);
        drain("reset_mid");
        check_clients("reset_mid");
      end

      "err_report": begin
        $display("  jobs retire their last read while their error reports wait behind host errors");
        u_axi_mem.err_range_en = 1;
        u_axi_mem.err_lo = READ_BASE + 3 * READ_AREA_BYTES;
        u_axi_mem.err_hi = READ_BASE + 5 * READ_AREA_BYTES - 1;
        u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
        g_rd[0].u_client.area_base = READ_BASE + 4 * READ_AREA_BYTES;
        g_rd[3].u_client.max_outstanding = 2;
        g_rd[4].u_client.max_outstanding = 2;
        report_check_on = 1;
        g_rd[0].u_client.enable = 1;
        g_rd[3].u_client.enable = 1;
        g_rd[4].u_client.enable = 1;
        repeat (4000) @(posedge clk);
        drain("err_report");
        report_check_on = 0;
        check_clients("err_report");
        check(reported_jobs == NUM_JOBS'(5'b11000), $sformatf(
              "err_report: jobs 3 and 4 reported (%h)", reported_jobs));
        check(host_reports > 0, $sformatf("err_report: host errors reported (%0d)", host_reports));
        check(retired_waits > 0, $sformatf(
              "err_report: reports waited with nothing outstanding (%0d cycles)", retired_waits));
      end

      "ctx_read_err": begin
        int rd_ctx[NUM_RD_CLIENTS] = '{0, 1, 2, 3, 4, 5};
        int wr_ctx[NUM_WR_CLIENTS] = '{0, 1, 2, 3, 4, 7};
        int wr_jobs[NUM_WR_CLIENTS] = '{-1, 1, 2, 3, 4, -1};
        longint unsigned fail_base;
        $display("  the last outstanding read of context 5 fails, among other contexts' traffic");
        fix_contexts(rd_ctx, wr_ctx, wr_jobs);
        fail_base = READ_BASE + 4 * READ_AREA_BYTES;

        // Fail reads from the fail area up, and every write of the host and of jobs 1 to 4. A write
        // error of the host or of a lower job can meet the last read error of context 5.
        u_axi_mem.err_range_en = 1;
        u_axi_mem.err_lo = fail_base;
        u_axi_mem.err_hi = CPL_BASE + 64'hFFF;
        u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
        u_axi_mem.err_range_write_ids = '0;
        for (int c = 0; c <= 4; c++) u_axi_mem.err_range_write_ids[c] = 1'b1;
        u_axi_mem.r_delay[RD_REFC] = 150;
        g_rd[RD_HOST_CMD].u_client.area_base = fail_base;
        g_wr[1].u_client.max_outstanding = 16;
        g_wr[2].u_client.max_outstanding = 16;
        g_wr[3].u_client.max_outstanding = 16;
        g_wr[4].u_client.max_outstanding = 16;
        g_rd[RD_REFC].u_client.max_outstanding = 5;
        g_rd[RD_REFC].u_client.gap_pct = 30;
        status_check_on = 1;
        set_clients(1);
        g_rd[RD_REFC].u_client.enable = 0;
        repeat (300) @(posedge clk);

        // Alternate runs that fail throughout with runs whose last read alone fails. Go on past 20
        // runs until another report has delayed one of context 5, at most 80 runs.
        for (int run = 0; (run < 20) || ((run < 80) && (report_delay_max == report_delay_min));
             run++) begin
          start_run(0, RD_REFC, 1 + $urandom % 6,
                    (run % 2 == 0) ? READ_BASE + 2 * READ_AREA_BYTES : fail_base, fail_base);
          settle_run($sformatf("ctx_read_err run %0d", run), 0, RD_REFC, RD_REFC);
          repeat (20 + $urandom % 200) @(posedge clk);
        end
        drain("ctx_read_err");
        status_check_on = 0;
        check_clients("ctx_read_err");
        check_target("ctx_read_err", 20, 1);
      end

      "ctx_write_err": begin
        int rd_ctx[NUM_RD_CLIENTS] = '{0, 1, 2, 3, 4, 6};
        int wr_ctx[NUM_WR_CLIENTS] = '{0, 1, 2, 3, 5, 7};
        int wr_jobs[NUM_WR_CLIENTS] = '{-1, -1, -1, -1, -1, -1};
        longint unsigned slot_base;
        $display("  the last outstanding write of context 5 fails, among other contexts' traffic");
        fix_contexts(rd_ctx, wr_ctx, wr_jobs);
        slot_base = DPB_BASE + 5 * 64'h10_0000;

        // Fail every read and the writes of context 5 to its fail area. A read error of the host
        // or of a lower job can meet the last write error of context 5.
        u_axi_mem.err_range_en = 1;
        u_axi_mem.err_lo = READ_BASE;
        u_axi_mem.err_hi = slot_base + 64'h8000 + 32 * 64 - 1;
        u_axi_mem.err_range_resp = AXI_RESP_SLVERR;
        u_axi_mem.err_range_write_ids = 1 << WR_DBF_PIXEL;
        u_axi_mem.b_delay[WR_DBF_PIXEL] = 150;
        g_rd[1].u_client.max_outstanding = 16;
        g_rd[2].u_client.max_outstanding = 16;
        g_rd[3].u_client.max_outstanding = 16;
        g_rd[4].u_client.max_outstanding = 16;
        g_wr[WR_DBF_PIXEL].u_client.max_outstanding = 5;
        status_check_on = 1;
        set_clients(1);
        g_wr[WR_DBF_PIXEL].u_client.enable = 0;
        repeat (300) @(posedge clk);

        // Alternate runs that fail throughout with runs whose last write alone fails
        for (int run = 0; run < 20; run++) begin
          start_run(1, WR_DBF_PIXEL, 1 + $urandom % 6,
                    slot_base + ((run % 2 == 0) ? 64'hC000 : 64'h8000), slot_base + 64'h8000);
          settle_run($sformatf("ctx_write_err run %0d", run), 1, WR_DBF_PIXEL, 8 + WR_DBF_PIXEL);
          repeat (20 + $urandom % 200) @(posedge clk);
        end
        drain("ctx_write_err");
        status_check_on = 0;
        check_clients("ctx_write_err");
        check_memory("ctx_write_err");
        check_target("ctx_write_err", 20, 1);
      end

      "wait_read": begin
        int rd_ctx [NUM_RD_CLIENTS] = '{0, 1, 2, 3, 9, 5};
        int wr_ctx [NUM_WR_CLIENTS] = '{0, 1, 2, 3, 4, 7};
        int wr_jobs[NUM_WR_CLIENTS] = '{-1, -1, -1, -1, -1, -1};
        $display("  a read of context 9, job 4 waits behind ntv_refc reads until taken");
        fix_contexts(rd_ctx, wr_ctx, wr_jobs);
        status_check_on = 1;
        offer_check_on = 1;
        watch_write = 0;
        watch_client = RD_MVP_COL;

        // Fill the address queue with ntv_refc reads while AR is stalled
        u_axi_mem.ready_pct = 0;
        g_rd[RD_REFC].u_client.enable = 1;
        repeat (50) @(posedge clk);
        g_rd[RD_MVP_COL].u_client.request_limit = 1;
        g_rd[RD_MVP_COL].u_client.requested = 0;
        g_rd[RD_MVP_COL].u_client.gap_pct = 0;
        g_rd[RD_MVP_COL].u_client.enable = 1;
        repeat (300) @(posedge clk);
        $display("  wait_read: the read waited %0d cycles", offer_waits);
        check(rd_offer[RD_MVP_COL] && offer_waits >= 250, $sformatf(
              "wait_read: the read waits for the port (%0d cycles)", offer_waits));
        check(memstat.ctx_busy[9] && memstat.job_busy[4],
              "wait_read: context 9 and job 4 busy while the read waits");

        // Release AR and let the read through
        g_rd[RD_REFC].u_client.enable = 0;
        u_axi_mem.ready_pct = 70;
        settle_watch("wait_read", 9, 4);
        drain("wait_read");
        offer_check_on  = 0;
        status_check_on = 0;
        check_clients("wait_read");
        check(offer_failures == 0, $sformatf(
              "wait_read: every offered request kept its context and job busy (%0d misses)",
              offer_failures
              ));
        check(status_failures == 0, $sformatf(
              "wait_read: busy covers every taken request until answered (%0d misses)",
              status_failures
              ));
      end

      "wait_write": begin
        int rd_ctx [NUM_RD_CLIENTS] = '{0, 1, 2, 3, 4, 6};
        int wr_ctx [NUM_WR_CLIENTS] = '{0, 1, 2, 3, 4, 10};
        int wr_jobs[NUM_WR_CLIENTS] = '{-1, -1, -1, -1, -1, -1};
        $display("  a write of context 10, job 13 waits while ntv_dbf holds the write port");
        fix_contexts(rd_ctx, wr_ctx, wr_jobs);
        status_check_on = 1;
        offer_check_on = 1;
        watch_write = 1;
        watch_client = WR_DPB_DESC;

        // Fill the beat store with ntv_dbf bursts while AW and W are stalled
        u_axi_mem.ready_pct = 0;
        g_wr[WR_DBF_PIXEL].u_client.enable = 1;
        repeat (50) @(posedge clk);
        g_wr[WR_DPB_DESC].u_client.request_limit = 1;
        g_wr[WR_DPB_DESC].u_client.requested = 0;
        g_wr[WR_DPB_DESC].u_client.gap_pct = 0;
        g_wr[WR_DPB_DESC].u_client.enable = 1;
        repeat (300) @(posedge clk);
        $display("  wait_write: the write waited %0d cycles, ntv_dbf has %0d bursts taken",
                 offer_waits, g_wr[WR_DBF_PIXEL].u_client.pending.size());
        check(wr_offer[WR_DPB_DESC] && offer_waits >= 250, $sformatf(
              "wait_write: the write waits for the port (%0d cycles)", offer_waits));
        check(memstat.ctx_busy[10] && memstat.job_busy[13],
              "wait_write: context 10 and job 13 busy while the write waits");

        // Release AW and W and let the write through
        g_wr[WR_DBF_PIXEL].u_client.enable = 0;
        u_axi_mem.ready_pct = 70;
        settle_watch("wait_write", 10, 13);
        drain("wait_write");
        offer_check_on  = 0;
        status_check_on = 0;
        check_clients("wait_write");
        check_memory("wait_write");
        check(offer_failures == 0, $sformatf(
              "wait_write: every offered request kept its context and job busy (%0d misses)",
              offer_failures
              ));
        check(status_failures == 0, $sformatf(
              "wait_write: busy covers every taken request until answered (%0d misses)",
              status_failures
              ));
      end

      "ctx_guard_drop": begin
        int rd_ctx [NUM_RD_CLIENTS] = '{0, 1, 2, 3, 4, 6};
        int wr_ctx [NUM_WR_CLIENTS] = '{0, 1, 2, 5, 6, 7};
        int wr_jobs[NUM_WR_CLIENTS] = '{-1, -1, -1, -1, -1, -1};
        $display("  the last outstanding write of context 5 is dropped by the write guard");
        fix_contexts(rd_ctx, wr_ctx, wr_jobs);
        u_dut.u_mem_check.guard_expected = 1;
        g_wr[WR_MVP_MOTION].u_client.bad_addr = BAD_ADDR;
        g_wr[WR_MVP_MOTION].u_client.last_bad = 1;
        g_wr[WR_MVP_MOTION].u_client.max_outstanding = 5;
        status_check_on = 1;
        set_clients(1);
        g_wr[WR_MVP_MOTION].u_client.enable = 0;
        repeat (300) @(posedge clk);
        for (int run = 0; run < 4; run++) begin
          start_run(1, WR_MVP_MOTION, 1 + $urandom % 5, DPB_BASE + 5 * 64'h10_0000, 0);
          settle_run($sformatf("ctx_guard_drop run %0d", run), 1, WR_MVP_MOTION, 8 + WR_MVP_MOTION);
          repeat (20 + $urandom % 200) @(posedge clk);
        end
        drain("ctx_guard_drop");
        status_check_on = 0;
        check_clients("ctx_guard_drop");
        check_memory("ctx_guard_drop");
        check(g_wr[WR_MVP_MOTION].u_client.dropped_seen == 4 && target_last_drops == 4, $sformatf(
              "ctx_guard_drop: every run ended with a dropped write (%0d answered, %0d last)",
              g_wr[WR_MVP_MOTION].u_client.dropped_seen,
              target_last_drops
              ));
        check(guard_pulses == 4, $sformatf("ctx_guard_drop: 4 guard faults (%0d)", guard_pulses));
        check_target("ctx_guard_drop", 4, 0);
      end

      default: begin
        $display("  unknown case %s", test_case);
        failures++;
      end
    endcase

    $display("tb_mem: %0d reads, %0d writes, %0d error responses, %0d reads in flight at most",
             u_axi_mem.reads_accepted, u_axi_mem.writes_accepted, u_axi_mem.error_responses,
             u_axi_mem.max_reads_outstanding);
    $display("tb_mem: case %s: %0d checks, %0d failed", test_case, checks, failures);
    if (failures == 0) $display("RESULT PASS");
    else $display("RESULT FAIL");
    $finish;
  end

  // Hang guard
  initial begin
    #2000000;
    $display("tb_mem: time-out");
    $display("RESULT FAIL");
    $finish;
  end

endmodule
