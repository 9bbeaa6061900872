// Offset RAM assertions
module ntv_nal_store_check (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_wr,
    input logic ram_rd_en,
    input logic rd_addr_bank
);

  // Each entry has one port, so a read never meets a write of the same entry
  for (genvar index = 0; index < 2; index++) begin : g_bank
    a_one_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_wr[index] |-> !(ram_rd_en && (rd_addr_bank == 1'(index))));
  end

endmodule

bind ntv_nal_store ntv_nal_store_check u_store_check (
    .clk(clk),
    .rst_n(rst_n),
    .bank_wr(bank_wr),
    .ram_rd_en(ram_rd_en),
    .rd_addr_bank(ram_rd_addr[5])
);
