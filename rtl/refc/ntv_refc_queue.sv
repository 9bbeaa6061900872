// Queue in a RAM
module ntv_refc_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data
);

  // The head entry lives in the RAM's read register, so a pop is followed by the next
  // entry in the next cycle without a bubble
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] stored;
  logic push;
  logic pop;
  logic fetch;

  assign in_ready = rst_n && (stored != COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign fetch = (stored != '0) && (!out_valid || pop);

  ntv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en(fetch),
      .rd_addr(rd_ptr),
      .rd_data(out_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      out_valid <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(push) - COUNT_W'(fetch);
      if (fetch) begin
        out_valid <= 1'b1;
      end else if (pop) begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
