// Registers, rings and stream DMA
module ntv_host
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,
    ntv_mem_rd_if.client cmd_rd,
    ntv_mem_rd_if.client dma_rd,
    ntv_mem_wr_if.client cpl_wr,
    ntv_ctxtab_if.host ctxtab,
    ntv_memstat_if.host memstat,
    ntv_stream_if.source stream,
    ntv_cmpl_if.host cmpl,
    ntv_ctxrst_if.host ctxrst
);

  localparam int unsigned RING_SIZE_W = 17;
  localparam int unsigned RING_IDX_W = 16;

  logic enable;
  logic fatal;
  logic run;
  addr_t cmd_base;
  logic [RING_SIZE_W-1:0] cmd_size;
  logic [RING_IDX_W-1:0] cmd_tail;
  logic [RING_IDX_W-1:0] cmd_head;
  logic cmd_ring_reset;
  addr_t cpl_base;
  logic [RING_SIZE_W-1:0] cpl_size;
  logic [RING_IDX_W-1:0] cpl_head;
  logic [RING_IDX_W-1:0] cpl_tail;
  logic cpl_ring_reset;
  logic cpl_event;
  logic fatal_event;
  fatal_e fatal_cause;
  logic idle;
  logic hold;

  // Registers and interrupt
  ntv_host_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .enable(enable),
      .cmd_base(cmd_base),
      .cmd_size(cmd_size),
      .cmd_tail(cmd_tail),
      .cmd_head(cmd_head),
      .cmd_ring_reset(cmd_ring_reset),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_head(cpl_head),
      .cpl_tail(cpl_tail),
      .cpl_ring_reset(cpl_ring_reset),
      .cpl_event(cpl_event),
      .fatal_event(fatal_event),
      .fatal_cause_in(fatal_cause),
      .fatal(fatal),
      .idle(idle)
  );

  // Raise fatal on host transfer errors and dropped writes
  always_comb begin
    fatal_event = 1'b0;
    fatal_cause = FATAL_NONE;
    if (memstat.guard_fault) begin
      fatal_event = 1'b1;
      fatal_cause = FATAL_WRITE_GUARD;
    end else if (memstat.err_valid && memstat.err_host) begin
      fatal_event = 1'b1;
      fatal_cause = memstat.err_write ? FATAL_CPL_WRITE : FATAL_CMD_READ;
    end
  end

  assign run = enable && !fatal;

  // Command fetch
  logic entry_valid;
  logic entry_ready;
  cmd_entry_t entry;
  logic fetch_busy;
  logic fetch_busy_reads;

  ntv_host_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cmd_base(cmd_base),
      .cmd_size(cmd_size),
      .cmd_tail(cmd_tail),
      .ring_reset(cmd_ring_reset),
      .cmd_head(cmd_head),
      .cmd_rd(cmd_rd),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry(entry),
      .busy(fetch_busy),
      .reading(fetch_busy_reads)
  );

  // Checks and dispatch
  logic job_free;
  job_t next_job;
  logic [NUM_CTX-1:0] ctx_quiet;
  logic [NUM_CTX-1:0] ctx_fenced;
  logic close_valid;
  ctx_t close_ctx;
  logic alloc_valid;
  job_t alloc_job;
  logic [7:0] alloc_ctx;
  tag_t alloc_tag;
  logic alloc_bad;
  logic alloc_close;
  logic job_valid;
  logic job_ready;
  job_desc_t job_desc;
  addr_t job_addr;
  logic disp_busy;

  ntv_host_disp u_disp (
      .clk(clk),
      .rst_n(rst_n),
      .stop(fatal),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry(entry),
      .job_free(job_free),
      .next_job(next_job),
      .ctx_quiet(ctx_quiet),
      .ctx_fenced(ctx_fenced),
      .close_valid(close_valid),
      .close_ctx(close_ctx),
      .alloc_valid(alloc_valid),
      .alloc_job(alloc_job),
      .alloc_ctx(alloc_ctx),
      .alloc_tag(alloc_tag),
      .alloc_bad(alloc_bad),
      .alloc_close(alloc_close),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_addr(job_addr),
      .ctx_entry(ctxtab.entry),
      .busy(disp_busy)
  );

  assign ctxtab.cpl_base  = cpl_base;
  assign ctxtab.cpl_bytes = 32'(cpl_size) << 5;

  // Job beats and stream DMA
  logic stream_busy;
  ctx_t stream_ctx;

  ntv_host_stream u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_addr(job_addr),
      .dma_rd(dma_rd),
      .stream(stream),
      .busy(stream_busy),
      .busy_ctx(stream_ctx)
  );

  // Job table and retire
  logic done_valid;
  logic done_ready;
  cpl_entry_t done_entry;
  logic table_empty;
  logic all_finished;

  ntv_host_retire u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .stop(fatal),
      .alloc_valid(alloc_valid),
      .alloc_job(alloc_job),
      .alloc_ctx(alloc_ctx),
      .alloc_tag(alloc_tag),
      .alloc_bad(alloc_bad),
      .alloc_close(alloc_close),
      .job_free(job_free),
      .next_job(next_job),
      .ctx_quiet(ctx_quiet),
      .ctx_fenced(ctx_fenced),
      .close_valid(close_valid),
      .close_ctx(close_ctx),
      .result_valid(cmpl.job_valid),
      .result_ready(cmpl.job_ready),
      .result_job(cmpl.job),
      .result_status(cmpl.status),
      .result_slices(cmpl.slices),
      .result_bad_slices(cmpl.bad_slices),
      .err_valid(memstat.err_valid),
      .err_job(memstat.err_job),
      .err_host(memstat.err_host),
      .job_busy(memstat.job_busy),
      .ctx_busy(memstat.ctx_busy),
      .ctxrst(ctxrst),
      .stream_busy(stream_busy),
      .stream_ctx(stream_ctx),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_entry(done_entry),
      .empty(table_empty),
      .all_finished(all_finished)
  );

  // Completion writer
  logic cpl_busy;

  ntv_host_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .stop(fatal),
      .cpl_base(cpl_base),
      .cpl_size(cpl_size),
      .cpl_head(cpl_head),
      .ring_reset(cpl_ring_reset),
      .cpl_tail(cpl_tail),
      .cpl_event(cpl_event),
      .pic_valid(cmpl.pic_valid),
      .pic_ready(cmpl.pic_ready),
      .pic(cmpl.pic),
      .pic_done(cmpl.pic_done),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_entry(done_entry),
      .cpl_wr(cpl_wr),
      .busy(cpl_busy)
  );

  // Hold the bus once drained. With the enable cleared every job must retire, after a fatal error every job must finish.
  logic drained;

  assign drained = !run && !stream_busy && !cpl_busy &&
      (fatal ? (all_finished && !fetch_busy_reads) : (!fetch_busy && !disp_busy && table_empty));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
    end else begin
      hold <= drained;
    end
  end

  assign memstat.hold = hold;
  assign idle = hold && memstat.idle;

  // Unused. The failing job names its context in the job table.
  logic unused;
  assign unused = ^{s_axil_awprot, s_axil_arprot, memstat.err_ctx};

endmodule
