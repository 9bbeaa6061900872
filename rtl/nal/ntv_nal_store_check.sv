// Offset RAM assertions
module ntv_nal_store_check (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_wr,
    input logic ram_rd_en,
    input logic rd_addr_bank,
    input logic build_start,
    input logic build_pps,
    input logic offset_wr,
    input logic commit,
    input logic act_busy,
    input logic act_fenced,
    input logic ld_start,
    input logic ld_wait,
    input logic ld_run,
    input logic ld_last,
    input logic [1:0] sps_valid,
    input logic [1:0] pps_valid,
    input logic rd_valid,
    input logic rd_ready,
    input logic wr_valid,
    input logic wr_fenced
);

  // Each entry has one port, so a read never meets a write of the same entry
  for (genvar index = 0; index < 2; index++) begin : g_bank
    a_one_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_wr[index] |-> !(ram_rd_en && (rd_addr_bank == 1'(index))));
  end

  // Track an open build: from build_start to its commit or to the next slice activation
  logic build_live;
  logic build_sps;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_live <= 1'b0;
      build_sps  <= 1'b0;
    end else if (build_start) begin
      build_live <= 1'b1;
      build_sps  <= !build_pps;
    end else if (commit || act_busy) begin
      build_live <= 1'b0;
    end
  end

  // Parameter sets are built after build_start and up to commit, never while a slice activates,
  // and only an SPS has offsets. The proof oneport_nal assumes this.
  a_build_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (build_start |-> !act_busy && !offset_wr && !commit) and
      ((offset_wr || commit) |-> build_live && !act_busy) and (offset_wr |-> build_sps));

  // A load of a fenced context never starts, leaves its wait for the writer only to stop, and offers
  // no read that was not already offered
  logic rd_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_held <= 1'b0;
    end else begin
      rd_held <= rd_valid && !rd_ready;
    end
  end

  a_fence_no_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_fenced |-> !ld_start && !(ld_run && rd_valid && !rd_held));

  // The last response of a fenced load can still arrive, but it marks no entry valid
  a_fence_no_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_fenced && ld_run && ld_last |=> ((sps_valid & ~$past(sps_valid)) == '0) &&
      ((pps_valid & ~$past(pps_valid)) == '0));

  a_fence_load_stops :
  assert property (@(posedge clk) disable iff (!rst_n) act_fenced && ld_wait |=> !ld_run);

  // The writer offers no new burst of a context whose fence has been up for a cycle
  a_fence_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      wr_fenced
  ) && wr_fenced && wr_valid |-> $past(
      wr_valid
  ));

endmodule

bind ntv_nal_store ntv_nal_store_check u_store_check (
    .clk(clk),
    .rst_n(rst_n),
    .bank_wr(bank_wr),
    .ram_rd_en(ram_rd_en),
    .rd_addr_bank(ram_rd_addr[5]),
    .build_start(build_start),
    .build_pps(build_pps),
    .offset_wr(offset_wr),
    .commit(commit),
    .act_busy(act_req || (act_state != ACT_IDLE)),
    .act_fenced(act_fenced),
    .ld_start(ld_start),
    .ld_wait(ld_state == LD_WAIT),
    .ld_run(ld_state == LD_RUN),
    .ld_last(ld_last),
    .sps_valid(sps_valid),
    .pps_valid(pps_valid),
    .rd_valid(ps_rd.req_valid),
    .rd_ready(ps_rd.req_ready),
    .wr_valid(ps_wr.req_valid),
    .wr_fenced(fence && (ps_wr.req_ctx == fence_ctx))
);
