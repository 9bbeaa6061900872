// One-port rules of ntv_mbsyn
module ntv_mbsyn_oneport (
    input logic clk,
    input logic rst_n
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Start from reset
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

endmodule

// Neighbour lines
module ntv_mbsyn_edges_oneport (
    input logic clk,
    input logic rst_n,
    input logic nbr_rd,
    input logic nbr_we
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(nbr_rd && nbr_we));
    end
  end

endmodule

bind ntv_mbsyn ntv_mbsyn_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n)
);

bind ntv_mbsyn_edges ntv_mbsyn_edges_oneport u_edges_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .nbr_rd(nbr_rd),
    .nbr_we(nbr_we)
);
