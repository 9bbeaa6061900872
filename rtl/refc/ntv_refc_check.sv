// Reference cache assertions
module ntv_refc_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic rd_ready,
    input addr_t rd_addr,
    input ctx_t rd_ctx,
    input job_t rd_job,
    input logic read_pending,
    input ctx_t pic_ctx,
    input job_t pic_job,
    input logic [7:0] miss_new,
    input logic [7:0] miss_valid,
    input addr_t [7:0] miss_addr,
    input addr_t window_base,
    input logic [MB_COLS_W-1:0] width_mbs,
    input logic [MB_POS_W-1:0] height_mbs,
    input logic win_valid,
    input logic win_ready,
    input logic win_last,
    input logic win_last_of_mb,
    input logic motion_ready,
    input logic clear,
    input logic walk_busy
);

  logic [31:0] picture_bytes;

  assign picture_bytes = 32'(PAGE_BYTES) * ((32'(width_mbs) + 1) >> 1) * ((32'(height_mbs) + 1) >> 1);

  // Every block read falls inside the pages of the reference picture
  for (genvar j = 0; j < 8; j++) begin : g_miss
    a_read_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_new[j] |-> (miss_addr[j] >= window_base)
        && (miss_addr[j] + 40'd64 <= window_base + addr_t'(picture_bytes))
        && (miss_addr[j][5:0] == '0));
  end

  // A read request holds until taken
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ) && $stable(
      rd_ctx
  ) && $stable(
      rd_job
  ));

  // Keep the context and job of the picture that queued each miss
  ctx_t [7:0] owner_ctx;
  job_t [7:0] owner_job;

  always_ff @(posedge clk) begin
    for (int j = 0; j < 8; j++) begin
      if (miss_new[j]) begin
        owner_ctx[j] <= pic_ctx;
        owner_job[j] <= pic_job;
      end
    end
  end

  // Every read carries the context and job of the picture that queued it, also after that
  // picture was flushed and the next one started
  for (genvar j = 0; j < 8; j++) begin : g_owner
    a_read_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && miss_valid[j] |-> (rd_ctx == owner_ctx[j]) && (rd_job == owner_job[j]));
  end

  // ntv_bectl sees every queued or offered read, and a clear keeps only a read offered and not taken
  a_read_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_valid || miss_valid != '0) |-> read_pending);

  logic offer_held;

  assign offer_held = rd_valid && !rd_ready;

  a_clear_drops :
  assert property (@(posedge clk) disable iff (!rst_n) clear && !offer_held |=> miss_valid == '0);

  a_clear_keeps_offer :
  assert property (@(posedge clk) disable iff (!rst_n) clear && offer_held |=> $onehot(miss_valid));

  // A window beat holds until taken or the picture is dropped, and a macroblock ends on a window end
  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    win_valid && !win_ready |=> win_valid);

  a_last_of_mb :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid && win_last_of_mb |-> win_last);

  // Flush and picture start drop the motion queue and the walk
  a_walk_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !walk_busy);

  // Nothing is offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !rd_valid && !win_valid && !motion_ready);

endmodule

bind ntv_refc ntv_refc_check u_refc_check (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(ref_rd.req_valid),
    .rd_ready(ref_rd.req_ready),
    .rd_addr(ref_rd.req_addr),
    .rd_ctx(ref_rd.req_ctx),
    .rd_job(ref_rd.req_job),
    .read_pending(sync.refc_read_pending),
    .pic_ctx(sync.pic.ctx),
    .pic_job(sync.pic.job),
    .miss_new(u_tags.miss_new),
    .miss_valid(u_tags.miss_valid),
    .miss_addr(u_tags.cmp_addr),
    .window_base(u_tags.cmp_base),
    .width_mbs(sync.pic.width_mbs),
    .height_mbs(sync.pic.height_mbs),
    .win_valid(win.valid),
    .win_ready(win.ready),
    .win_last(win.last),
    .win_last_of_mb(win.last_of_mb),
    .motion_ready(motion.ready),
    .clear(sync.flush || sync.pic_start),
    .walk_busy(queue_valid || busy || a_valid || b_valid)
);
