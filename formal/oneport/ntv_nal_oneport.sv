// One-port rules of ntv_nal
module ntv_nal_oneport (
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

// POC offsets: each entry has one port
module ntv_nal_store_oneport (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_wr,
    input logic ram_rd_en,
    input logic rd_addr_bank
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(bank_wr[0] && ram_rd_en && !rd_addr_bank));
      assert (!(bank_wr[1] && ram_rd_en && rd_addr_bank));
    end
  end

endmodule

bind ntv_nal ntv_nal_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n)
);

bind ntv_nal_store ntv_nal_store_oneport u_store_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .bank_wr(bank_wr),
    .ram_rd_en(ram_rd_en),
    .rd_addr_bank(ram_rd_addr[5])
);
