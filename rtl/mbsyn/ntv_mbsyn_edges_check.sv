// Neighbor line buffer assertions
module ntv_mbsyn_edges_check (
    input logic clk,
    input logic rst_n,
    input logic nbr_rd,
    input logic nbr_we,
    input logic latch_top
);

  // The line buffers have one port, so a read and an edge write never meet
  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(nbr_rd && nbr_we));

  // Read data is taken in the next cycle, before any write can reach the buffers
  a_latch_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) latch_top |-> $past(nbr_rd));

endmodule

bind ntv_mbsyn_edges ntv_mbsyn_edges_check u_edges_check (
    .clk(clk),
    .rst_n(rst_n),
    .nbr_rd(nbr_rd),
    .nbr_we(nbr_we),
    .latch_top(latch_top)
);
