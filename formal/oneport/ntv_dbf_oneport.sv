// One-port rules of ntv_dbf
module ntv_dbf_oneport (
    input logic clk,
    input logic rst_n,
    input logic line_rd_en,
    input logic line_wr_en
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

  // Line buffer
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(line_rd_en && line_wr_en));
    end
  end

endmodule

bind ntv_dbf ntv_dbf_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .line_rd_en(line_rd_en),
    .line_wr_en(line_wr_en)
);
