// One-read one-write macro model
module ntv_macro_1r1w_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic wen_in,
    input logic [ADDR_W-1:0] raddr_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in,
    output logic [WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read with one cycle of latency
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
