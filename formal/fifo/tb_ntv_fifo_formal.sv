// FIFO order properties in simulation
module tb_ntv_fifo_formal;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WIDTH = 4;

  logic clk = 1'b0;
  logic rst_n;
  logic [4:0] in_valid;
  logic [4:0][WIDTH-1:0] in_data;
  logic [4:0] out_ready;
  logic [4:0] watch;

  always #5 clk = ~clk;

  // One harness per depth from 1 to 5
  for (genvar index = 0; index < 5; index++) begin : g_depth
    ntv_fifo_formal #(
        .WIDTH(WIDTH),
        .DEPTH(index + 1)
    ) u_harness (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid[index]),
        .in_data(in_data[index]),
        .out_ready(out_ready[index]),
        .watch(watch[index])
    );
  end

  // Drive random traffic with a reset now and then
  initial begin
    int unsigned seed;
    int unsigned outputs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    in_valid = '0;
    in_data = '0;
    out_ready = '0;
    watch = '0;
    outputs = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle >= 2) && ($urandom_range(999) != 0);
      for (int index = 0; index < 5; index++) begin
        in_valid[index] = ($urandom_range(99) < ((cycle / 2000) % 2 ? 80 : 40));
        in_data[index] = WIDTH'($urandom);
        out_ready[index] = ($urandom_range(99) < ((cycle / 2000) % 2 ? 40 : 80));
        watch[index] = ($urandom_range(9) == 0);
      end
      if (rst_n && g_depth[2].u_harness.watched_out) outputs++;
    end
    $display("tb_fifo: %0d cycles, %0d watched items checked at depth 3", CYCLES, outputs);
    if (outputs == 0) $fatal(1, "tb_fifo: no watched item left the FIFO");
    $display("RESULT: PASS");
    $finish;
  end

endmodule
