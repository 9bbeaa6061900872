// Back end fence assertions
module ntv_be_fence_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fence_req,
    input ctx_t fence_ctx,
    input logic be_done,
    input logic bectl_rd_valid,
    input ctx_t bectl_rd_ctx,
    input logic mvp_rd_valid,
    input ctx_t mvp_rd_ctx,
    input logic refc_rd_valid,
    input ctx_t refc_rd_ctx,
    input logic mvp_wr_valid,
    input ctx_t mvp_wr_ctx,
    input logic dbf_wr_valid,
    input ctx_t dbf_wr_ctx
);

  logic fenced;

  // Back end done with the fenced context
  assign fenced = fence_req && be_done;

  // No back end request of the fenced context is offered while the fence waits on the rest
  a_fence_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fenced |-> !(bectl_rd_valid && (bectl_rd_ctx == fence_ctx)));

  a_fence_col_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fenced |-> !(mvp_rd_valid && (mvp_rd_ctx == fence_ctx)));

  a_fence_ref_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    fenced |-> !(refc_rd_valid && (refc_rd_ctx == fence_ctx)));

  a_fence_motion_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    fenced |-> !(mvp_wr_valid && (mvp_wr_ctx == fence_ctx)));

  a_fence_pixel_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    fenced |-> !(dbf_wr_valid && (dbf_wr_ctx == fence_ctx)));

endmodule

bind ntv_top ntv_be_fence_check u_be_fence_check (
    .clk(clk),
    .rst_n(rst_n),
    .fence_req(ctxrst.req),
    .fence_ctx(ctxrst.ctx),
    .be_done(ctxrst.be_done),
    .bectl_rd_valid(bectl_rd.req_valid),
    .bectl_rd_ctx(bectl_rd.req_ctx),
    .mvp_rd_valid(mvp_rd.req_valid),
    .mvp_rd_ctx(mvp_rd.req_ctx),
    .refc_rd_valid(refc_rd.req_valid),
    .refc_rd_ctx(refc_rd.req_ctx),
    .mvp_wr_valid(mvp_wr.req_valid),
    .mvp_wr_ctx(mvp_wr.req_ctx),
    .dbf_wr_valid(dbf_wr.req_valid),
    .dbf_wr_ctx(dbf_wr.req_ctx)
);
