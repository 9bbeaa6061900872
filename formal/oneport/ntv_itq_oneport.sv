// One-port rules of ntv_itq
module ntv_itq_oneport (
    input logic clk,
    input logic rst_n,
    input logic scaling_wr_en,
    input logic scaling_rd_en,
    input logic ring_rd_en,
    input logic write_pending,
    input logic block_wr,
    input logic block_rd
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

  // Scaling store, coefficient ring and block store
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(scaling_wr_en && scaling_rd_en));
      assert (!(ring_rd_en && write_pending));
      assert (!(block_wr && block_rd));
    end
  end

endmodule

bind ntv_itq ntv_itq_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .scaling_wr_en(scaling_wr_en),
    .scaling_rd_en(scaling_rd_en),
    .ring_rd_en(ring_rd_en),
    .write_pending(write_pending),
    .block_wr(block_wr),
    .block_rd(block_rd)
);
