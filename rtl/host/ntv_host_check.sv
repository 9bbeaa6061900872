// Host assertions
module ntv_host_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic stream_valid,
    input logic stream_ready,
    input logic stream_is_job,
    input job_desc_t stream_job,
    input beat_t stream_data,
    input logic [5:0] stream_bytes,
    input logic stream_last,
    input logic cmd_req_valid,
    input logic cmd_req_ready,
    input addr_t cmd_req_addr,
    input logic dma_req_valid,
    input logic dma_req_ready,
    input addr_t dma_req_addr,
    input ctx_t dma_req_ctx,
    input job_t dma_req_job,
    input logic cpl_req_valid,
    input logic cpl_req_ready,
    input addr_t cpl_req_addr,
    input beat_t cpl_req_data,
    input strb_t cpl_req_strb,
    input logic cpl_req_last,
    input logic pic_valid,
    input logic pic_ready,
    input cpl_entry_t pic,
    input logic job_valid,
    input logic job_ready,
    input job_t result_job,
    input status_e result_status,
    input logic fence_req,
    input ctx_t fence_ctx,
    input logic fence_complete,
    input logic alloc_valid,
    input job_t alloc_job,
    input logic [7:0] alloc_ctx,
    input logic alloc_bad,
    input logic [NUM_CTX-1:0] ctx_fenced,
    input logic retire,
    input job_t retire_job,
    input logic [NUM_JOBS-1:0] job_valid_table,
    input logic [NUM_JOBS-1:0] job_busy,
    input logic err_valid,
    input logic err_host,
    input job_t err_job
);

  // No port takes a transfer in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
    !s_axil_awready && !s_axil_wready && !s_axil_arready && !pic_ready && !job_ready &&
    !cmd_req_valid && !dma_req_valid && !cpl_req_valid);

  // Register responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // Stream beats hold until taken and carry 1 to 32 bytes
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && !stream_ready |=>
    stream_valid && $stable(
      stream_is_job
  ) && $stable(
      stream_job
  ) && $stable(
      stream_data
  ) && $stable(
      stream_bytes
  ) && $stable(
      stream_last
  ));

  a_stream_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && !stream_is_job |-> stream_bytes >= 6'd1 && stream_bytes <= 6'd32);

  // Memory requests hold until taken, also after the enable is cleared or the fatal status is set
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_req_valid && !cmd_req_ready |=> cmd_req_valid && $stable(
      cmd_req_addr
  ));

  a_dma_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_req_valid && !dma_req_ready |=> dma_req_valid && $stable(
      dma_req_addr
  ));

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_req_valid && !cpl_req_ready |=>
    cpl_req_valid && $stable(
      cpl_req_addr
  ) && $stable(
      cpl_req_data
  ) && $stable(
      cpl_req_strb
  ) && $stable(
      cpl_req_last
  ));

  // Completions from ntv_dpb hold until taken
  a_pic_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pic_valid && !pic_ready |=> pic_valid && $stable(
      pic
  ));

  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      result_job
  ) && $stable(
      result_status
  ));

  // A result names a job in flight
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && job_ready |-> job_valid_table[result_job]);

  // The fence holds its context until every unit is done
  a_fence_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_req && !fence_complete |=> fence_req && $stable(
      fence_ctx
  ));

  // Jobs are allocated to free numbers and retire once, in allocation order, with no traffic left
  job_t expected_retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_retire <= '0;
    end else if (retire) begin
      expected_retire <= expected_retire + 1'b1;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !job_valid_table[alloc_job]);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> job_valid_table[retire_job] && (retire_job == expected_retire) &&
    !job_busy[retire_job]);

  // Jobs whose context fence has completed, until their number is allocated again
  logic [NUM_JOBS-1:0][7:0] job_ctx;
  logic [NUM_JOBS-1:0] fenced_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ctx <= '0;
      fenced_done <= '0;
    end else begin
      for (int i = 0; i < NUM_JOBS; i++) begin
        if (alloc_valid && alloc_job == JOB_W'(i)) begin
          job_ctx[i] <= alloc_ctx;
          fenced_done[i] <= 1'b0;
        end else if (fence_complete && job_valid_table[i] && job_ctx[i] == 8'(fence_ctx)) begin
          fenced_done[i] <= 1'b1;
        end
      end
    end
  end

  // A fence is final: no error report or TIMEOUT of the work it waited for or ended comes after it
  a_fence_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(err_valid && !err_host && fenced_done[err_job]) &&
    !(job_valid && job_ready && result_status == ST_TIMEOUT && fenced_done[result_job]));

  // Nothing of a fenced job is offered after its fence: no result, no job beat and no bitstream read
  a_fence_no_late_work :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(job_valid && fenced_done[result_job]) &&
    !(stream_valid && stream_is_job && fenced_done[stream_job.job]) &&
    !(dma_req_valid && fenced_done[dma_req_job]));

  // No command of a fenced context starts, and its fence ends with no bitstream read of it offered
  a_fence_no_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc_bad |-> !ctx_fenced[ctx_t'(alloc_ctx)]);

  a_fence_stream_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_complete |-> !(dma_req_valid && (dma_req_ctx == fence_ctx)));

  // After the first cycle of a fence, a PIC entry of its context is offered only if it was offered
  // before
  logic pic_offered;
  logic fence_req_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_offered <= 1'b0;
      fence_req_last <= 1'b0;
    end else begin
      pic_offered <= pic_valid && !pic_ready;
      fence_req_last <= fence_req;
    end
  end

  a_fence_pic_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_req && fence_req_last && pic_valid && (pic.ctx == 8'(fence_ctx)) |-> pic_offered);

endmodule

bind ntv_host ntv_host_check u_host_check (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .stream_valid(stream.valid),
    .stream_ready(stream.ready),
    .stream_is_job(stream.is_job),
    .stream_job(stream.job),
    .stream_data(stream.data),
    .stream_bytes(stream.bytes),
    .stream_last(stream.last),
    .cmd_req_valid(cmd_rd.req_valid),
    .cmd_req_ready(cmd_rd.req_ready),
    .cmd_req_addr(cmd_rd.req_addr),
    .dma_req_valid(dma_rd.req_valid),
    .dma_req_ready(dma_rd.req_ready),
    .dma_req_addr(dma_rd.req_addr),
    .dma_req_ctx(dma_rd.req_ctx),
    .dma_req_job(dma_rd.req_job),
    .cpl_req_valid(cpl_wr.req_valid),
    .cpl_req_ready(cpl_wr.req_ready),
    .cpl_req_addr(cpl_wr.req_addr),
    .cpl_req_data(cpl_wr.req_data),
    .cpl_req_strb(cpl_wr.req_strb),
    .cpl_req_last(cpl_wr.req_last),
    .pic_valid(cmpl.pic_valid),
    .pic_ready(cmpl.pic_ready),
    .pic(cmpl.pic),
    .job_valid(cmpl.job_valid),
    .job_ready(cmpl.job_ready),
    .result_job(cmpl.job),
    .result_status(cmpl.status),
    .fence_req(ctxrst.req),
    .fence_ctx(ctxrst.ctx),
    .fence_complete(u_retire.fence_complete),
    .alloc_valid(u_retire.alloc_valid),
    .alloc_job(u_retire.alloc_job),
    .alloc_ctx(u_retire.alloc_ctx),
    .alloc_bad(u_retire.alloc_bad),
    .ctx_fenced(u_retire.ctx_fenced),
    .retire(u_retire.retire),
    .retire_job(u_retire.head),
    .job_valid_table(u_retire.valid),
    .job_busy(memstat.job_busy),
    .err_valid(memstat.err_valid),
    .err_host(memstat.err_host),
    .err_job(memstat.err_job)
);
