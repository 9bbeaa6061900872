// One-port rules of ntv_mvp
module ntv_mvp_oneport (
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

// Neighbour line
module ntv_mvp_nbr_oneport (
    input logic clk,
    input logic rst_n,
    input logic line_rd,
    input logic line_wr
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(line_rd && line_wr));
    end
  end

endmodule

// List table: a read is served only when no write takes the port
module ntv_mvp_records_oneport (
    input logic clk,
    input logic rst_n,
    input logic table_wr,
    input logic ref_rd,
    input logic ref_rd_ready
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(table_wr && ref_rd && ref_rd_ready));
    end
  end

endmodule

// Co-located buffer
module ntv_mvp_col_oneport (
    input logic clk,
    input logic rst_n,
    input logic keep_beat,
    input logic buffer_rd
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(keep_beat && buffer_rd));
    end
  end

endmodule

bind ntv_mvp ntv_mvp_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n)
);

bind ntv_mvp_nbr ntv_mvp_nbr_oneport u_nbr_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .line_rd(line_rd),
    .line_wr(line_wr)
);

bind ntv_mvp_records ntv_mvp_records_oneport u_records_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .table_wr(table_wr),
    .ref_rd(ref_rd),
    .ref_rd_ready(ref_rd_ready)
);

bind ntv_mvp_col ntv_mvp_col_oneport u_col_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .keep_beat(keep_beat),
    .buffer_rd(buffer_rd)
);
