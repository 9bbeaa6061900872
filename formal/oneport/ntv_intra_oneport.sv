// One-port rules of ntv_intra
module ntv_intra_oneport (
    input logic clk,
    input logic rst_n,
    input logic pcm_word,
    input logic pcm_rd_en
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

  // PCM ring
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(pcm_word && pcm_rd_en));
    end
  end

endmodule

// Line buffer: a read of the row above or to the right never meets the write of a finished pair
module ntv_intra_nbr_oneport (
    input logic clk,
    input logic rst_n,
    input logic line_wr_en,
    input logic read_above,
    input logic read_right
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(line_wr_en && (read_above || read_right)));
    end
  end

endmodule

bind ntv_intra ntv_intra_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .pcm_word(pcm_word),
    .pcm_rd_en(pcm_rd_en)
);

bind ntv_intra_nbr ntv_intra_nbr_oneport u_nbr_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .line_wr_en(line_wr_en),
    .read_above(read_above),
    .read_right(read_right)
);
