// One-port rules of ntv_dbf
module ntv_dbf_oneport (
    input logic clk,
    input logic rst_n,
    input logic line_rd_en,
    input logic line_wr_en,
    input logic bank,
    input logic recon_wr_en,
    input logic recon_wr_bank,
    input logic [1:0] recon_wr,
    input logic [1:0] recon_rd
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

`ifdef NTV_ONEPORT_RECON
  // Writer rule of ntv_intra: rows go to the bank of the current step. The same rule is
  // a_recon_bank in ntv_intra_check and a_recon_write_bank in ntv_dbf_check.
  always_comb begin
    if (rst_n && !first_cycle && recon_wr_en) begin
      assume (recon_wr_bank == bank);
    end
  end

  // Reconstruction banks
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert ((recon_wr & recon_rd) == '0);
    end
  end
`else
  // Line buffer
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(line_rd_en && line_wr_en));
    end
  end
`endif

endmodule

bind ntv_dbf ntv_dbf_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .line_rd_en(line_rd_en),
    .line_wr_en(line_wr_en),
    .bank(bank),
    .recon_wr_en(recon.wr_en),
    .recon_wr_bank(recon.wr_bank),
    .recon_wr(recon_wr),
    .recon_rd({row_rd_en && !bank, row_rd_en && bank})
);
