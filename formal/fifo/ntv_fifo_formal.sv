// FIFO order and occupancy
module ntv_fifo_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,

    // Free inputs, new in every cycle
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic watch
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  ntv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  a_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // Items held, as the handshakes count them
  logic in_fire;
  logic out_fire;
  logic [COUNT_W:0] held;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + (COUNT_W + 1)'(in_fire) - (COUNT_W + 1)'(out_fire);
    end
  end

  // Follow one accepted item, chosen freely, through the items ahead of it
  logic watching;
  logic [WIDTH-1:0] watched;
  logic [COUNT_W:0] ahead;
  logic watched_out;

  assign watched_out = watching && out_fire && (ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watched <= '0;
      ahead <= '0;
    end else if (watching) begin
      if (out_fire) begin
        watching <= (ahead != '0);
        ahead <= ahead - (COUNT_W + 1)'(1);
      end
    end else if (in_fire && watch) begin
      watching <= 1'b1;
      watched <= in_data;
      ahead <= held - (COUNT_W + 1)'(out_fire);
    end
  end

  // The count is the number of items held and never exceeds the depth
  a_count :
  assert property (@(posedge clk) first_cycle || !rst_n || ({1'b0, count} == held));
  a_depth :
  assert property (@(posedge clk) first_cycle || !rst_n || (held <= (COUNT_W + 1)'(DEPTH)));

  // An item is offered exactly when one is held, and a FIFO with room takes the next
  a_valid :
  assert property (@(posedge clk) first_cycle || !rst_n || (out_valid == (held != '0)));
  a_room :
  assert property (@(posedge clk)
    first_cycle || !rst_n || (held >= (COUNT_W + 1)'(DEPTH)) || in_ready);

  // Items leave in the order they came, each once and unchanged
  a_order :
  assert property (@(posedge clk) first_cycle || !rst_n || !watched_out || (out_data == watched));
  a_ahead :
  assert property (@(posedge clk) first_cycle || !rst_n || !watching || (ahead < held));

  // The watched item can leave after others were ahead of it
  c_order :
  cover property (@(posedge clk) rst_n && watched_out && (held == (COUNT_W + 1)'(DEPTH)));

endmodule
