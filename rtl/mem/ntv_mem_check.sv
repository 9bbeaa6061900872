// Memory port assertions
module ntv_mem_check
  import ntv_pkg::*;
#(
    localparam int unsigned RD_COUNT_W = $clog2(MAX_READS + 1),
    localparam int unsigned WR_COUNT_W = $clog2(MAX_WRITES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input axi_id_t m_axi_awid,
    input addr_t m_axi_awaddr,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input beat_t m_axi_wdata,
    input strb_t m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input axi_id_t m_axi_bid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input axi_id_t m_axi_arid,
    input addr_t m_axi_araddr,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input axi_id_t m_axi_rid,
    input logic m_axi_rlast,
    input logic [NUM_RD_CLIENTS-1:0] rd_req_valid,
    input logic [NUM_RD_CLIENTS-1:0] rd_req_ready,
    input addr_t [NUM_RD_CLIENTS-1:0] rd_req_addr,
    input ctx_t [NUM_RD_CLIENTS-1:0] rd_req_ctx,
    input job_t [NUM_RD_CLIENTS-1:0] rd_req_job,
    input logic [NUM_WR_CLIENTS-1:0] wr_req_valid,
    input logic [NUM_WR_CLIENTS-1:0] wr_req_ready,
    input addr_t [NUM_WR_CLIENTS-1:0] wr_req_addr,
    input ctx_t [NUM_WR_CLIENTS-1:0] wr_req_ctx,
    input job_t [NUM_WR_CLIENTS-1:0] wr_req_job,
    input logic [NUM_WR_CLIENTS-1:0] wr_req_last,
    input logic [NUM_RD_CLIENTS-1:0] rd_tag_valid,
    input logic [NUM_WR_CLIENTS-1:0] wr_tag_valid,
    input logic [RD_COUNT_W-1:0] rd_outstanding,
    input logic [WR_COUNT_W-1:0] wr_outstanding,
    input ctx_t issue_ctx,
    input ctx_entry_t [NUM_CTX-1:0] ctx_entry,
    input addr_t cpl_base,
    input logic [31:0] cpl_bytes,
    input logic guard_fault,
    input logic wr_second_beat,
    input logic err_valid,
    input logic err_host,
    input ctx_t err_ctx,
    input job_t err_job,
    input logic [NUM_CTX-1:0] ctx_busy,
    input logic [NUM_JOBS-1:0] job_busy,
    input logic rd_finish_valid,
    input logic rd_finish_err,
    input logic rd_finish_host,
    input job_t rd_finish_job,
    input logic wr_finish_valid,
    input logic wr_finish_err,
    input logic wr_finish_host,
    input job_t wr_finish_job
);

  // Set by a test that plants an illegal write on purpose
  bit guard_expected = 0;

  // Nothing is offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
    !m_axi_rready && !m_axi_bready && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
    (rd_req_ready == '0) && (wr_req_ready == '0));

  // Readies stay low in the first cycle after reset
  a_reset_first_cycle :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !m_axi_rready && !m_axi_bready && (rd_req_ready == '0) && (wr_req_ready == '0));

  // AXI channels hold their payload until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arid
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=>
    m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Addresses are whole 64-byte bursts
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == '0);

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == '0);

  // Responses belong to a client with a transaction outstanding
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready |->
    (m_axi_rid < AXI_ID_W'(NUM_RD_CLIENTS)) && rd_tag_valid[m_axi_rid[2:0]]);

  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && m_axi_bready |->
    (m_axi_bid < AXI_ID_W'(NUM_WR_CLIENTS)) && wr_tag_valid[m_axi_bid[2:0]]);

  // Outstanding limits
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= RD_COUNT_W'(MAX_READS));

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= WR_COUNT_W'(MAX_WRITES));

  // Client requests hold until taken. No stop, fatal error, flush or context fence withdraws one.
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd
    a_rd_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] && $stable(
        rd_req_addr[c]
    ) && $stable(
        rd_req_ctx[c]
    ) && $stable(
        rd_req_job[c]
    ));
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr
    a_wr_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid[c] && !wr_req_ready[c] |=> wr_req_valid[c] && $stable(
        wr_req_addr[c]
    ) && $stable(
        wr_req_ctx[c]
    ) && $stable(
        wr_req_job[c]
    ));
  end

  // An offered request keeps its context and job busy from the next cycle, waiting or counted
  logic [NUM_RD_CLIENTS-1:0] rd_offered;
  ctx_t [NUM_RD_CLIENTS-1:0] rd_offered_ctx;
  job_t [NUM_RD_CLIENTS-1:0] rd_offered_job;
  logic [NUM_WR_CLIENTS-1:0] wr_offered;
  ctx_t [NUM_WR_CLIENTS-1:0] wr_offered_ctx;
  job_t [NUM_WR_CLIENTS-1:0] wr_offered_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_offered <= '0;
      wr_offered <= '0;
    end else begin
      rd_offered <= rd_req_valid;
      wr_offered <= wr_req_valid;
    end
    rd_offered_ctx <= rd_req_ctx;
    rd_offered_job <= rd_req_job;
    wr_offered_ctx <= wr_req_ctx;
    wr_offered_job <= wr_req_job;
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_offer
    if (c != RD_HOST_CMD) begin : g_counted
      a_rd_offer_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
        rd_offered[c] |-> ctx_busy[rd_offered_ctx[c]] && job_busy[rd_offered_job[c]]);
    end
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_offer
    if (c != WR_HOST_CPL) begin : g_counted
      a_wr_offer_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
        wr_offered[c] |-> ctx_busy[wr_offered_ctx[c]] && job_busy[wr_offered_job[c]]);
    end
  end

  // A waiting client is granted within a bounded number of grants to others
  localparam int unsigned RD_WAIT_LIMIT = 14;
  localparam int unsigned WR_WAIT_LIMIT = 5;

  logic [NUM_RD_CLIENTS-1:0] rd_accept;
  logic [NUM_WR_CLIENTS-1:0] wr_accept;
  logic [NUM_RD_CLIENTS-1:0][4:0] rd_passed;
  logic [NUM_WR_CLIENTS-1:0][4:0] wr_passed;

  assign rd_accept = rd_req_valid & rd_req_ready;
  assign wr_accept = (wr_req_valid & wr_req_ready) & {NUM_WR_CLIENTS{!wr_second_beat}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_passed <= '0;
      wr_passed <= '0;
    end else begin
      for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
        if (!rd_req_valid[c] || rd_accept[c]) begin
          rd_passed[c] <= '0;
        end else if (rd_accept != '0) begin
          rd_passed[c] <= rd_passed[c] + 1'b1;
        end
      end
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (!wr_req_valid[c] || wr_accept[c] || (wr_req_ready[c] && wr_second_beat)) begin
          wr_passed[c] <= '0;
        end else if (wr_accept != '0) begin
          wr_passed[c] <= wr_passed[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_wait
    a_rd_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) rd_passed[c] <= 5'(RD_WAIT_LIMIT));
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_wait
    a_wr_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wr_passed[c] <= 5'(WR_WAIT_LIMIT));
  end

  // Every issued write lies inside the buffers of its context or the completion ring
  logic [AXI_ADDR_W:0] region_lo;
  logic [AXI_ADDR_W:0] region_hi;
  ctx_entry_t entry;

  always_comb begin
    entry = ctx_entry[issue_ctx];
    case (int'(m_axi_awid))
      WR_HOST_CPL: begin
        region_lo = {1'b0, cpl_base};
        region_hi = {1'b0, cpl_base} + (AXI_ADDR_W + 1)'(cpl_bytes);
      end
      WR_NAL_PS, WR_MBSYN_REC: begin
        region_lo = {1'b0, entry.ibuf_base};
        region_hi = {1'b0, entry.ibuf_base} + (AXI_ADDR_W + 1)'(entry.ibuf_bytes);
      end
      default: begin
        region_lo = {1'b0, entry.dpb_base};
        region_hi = {1'b0, entry.dpb_base} +
            (AXI_ADDR_W + 1)'(entry.slots) * (AXI_ADDR_W + 1)'(entry.slot_bytes);
      end
    endcase
  end

  a_write_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |->
    ({1'b0, m_axi_awaddr} >= region_lo) &&
    ({1'b0, m_axi_awaddr} + (AXI_ADDR_W + 1)'(BURST_BYTES) <= region_hi) &&
    ((int'(m_axi_awid) == WR_HOST_CPL) || entry.open));

  // A dropped write is a fault unless the test planted it
  a_write_guard :
  assert property (@(posedge clk) disable iff (!rst_n) guard_fault |-> guard_expected);

  // A context is busy in the cycle before each error report of its jobs
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_ctx_report_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ctx_busy[c] |=> !(err_valid && !err_host && err_ctx == CTX_W'(c)));
  end

  // A job is busy from each error response through the cycle of its report
  for (genvar j = 0; j < NUM_JOBS; j++) begin : g_job
    a_job_report_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rd_finish_valid && rd_finish_err && !rd_finish_host && rd_finish_job == JOB_W'(j)) ||
      (wr_finish_valid && wr_finish_err && !wr_finish_host && wr_finish_job == JOB_W'(j)) |=>
      (job_busy[j] until (err_valid && !err_host && err_job == JOB_W'(j))));
  end

  a_report_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid && !err_host |-> job_busy[err_job]);

  // Unused inputs
  logic unused;
  assign unused = ^{
    m_axi_rlast,
    wr_req_last,
    rd_offered[RD_HOST_CMD],
    rd_offered_ctx[RD_HOST_CMD],
    rd_offered_job[RD_HOST_CMD],
    wr_offered[WR_HOST_CPL],
    wr_offered_ctx[WR_HOST_CPL],
    wr_offered_job[WR_HOST_CPL]
  };

endmodule

bind ntv_mem ntv_mem_check u_mem_check (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_addr(rd_req_addr),
    .rd_req_ctx(rd_req_ctx),
    .rd_req_job(rd_req_job),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_req_addr(wr_req_addr),
    .wr_req_ctx(wr_req_ctx),
    .wr_req_job(wr_req_job),
    .wr_req_last(wr_req_last),
    .rd_tag_valid(u_rd.tag_out_valid),
    .wr_tag_valid(u_wr.tag_out_valid),
    .rd_outstanding(u_rd.outstanding),
    .wr_outstanding(u_wr.outstanding),
    .issue_ctx(u_wr.issue_ctx),
    .ctx_entry(ctxtab.entry),
    .cpl_base(ctxtab.cpl_base),
    .cpl_bytes(ctxtab.cpl_bytes),
    .guard_fault(memstat.guard_fault),
    .wr_second_beat(u_wr.second_beat),
    .err_valid(memstat.err_valid),
    .err_host(memstat.err_host),
    .err_ctx(memstat.err_ctx),
    .err_job(memstat.err_job),
    .ctx_busy(memstat.ctx_busy),
    .job_busy(memstat.job_busy),
    .rd_finish_valid(rd_finish_valid),
    .rd_finish_err(rd_finish_err),
    .rd_finish_host(rd_finish_host),
    .rd_finish_job(rd_finish_job),
    .wr_finish_valid(wr_finish_valid),
    .wr_finish_err(wr_finish_err),
    .wr_finish_host(wr_finish_host),
    .wr_finish_job(wr_finish_job)
);
