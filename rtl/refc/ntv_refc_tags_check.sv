// Reference cache line state assertions
module ntv_refc_tags_check
  import ntv_pkg::*;
  import ntv_refc_pkg::*;
#(
    parameter int unsigned PIN_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [BANKS-1:0][WAYS-1:0][PIN_W-1:0] pins,
    input logic [BANKS-1:0][WAYS-1:0][PIN_W-1:0] pin_inc,
    input logic [BANKS-1:0][WAYS-1:0][PIN_W-1:0] pin_dec,
    input logic [8:0] miss_new,
    input logic [8:0][BANK_W-1:0] miss_bank,
    input logic [8:0][WAY_W-1:0] miss_way,
    input logic fill_valid,
    input logic [BANK_W-1:0] fill_bank,
    input logic [WAY_W-1:0] fill_way,
    input logic [BANKS-1:0][WAYS-1:0] line_ready,
    input logic draining
);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      // A window releases only lines it pinned
      a_pin_underflow :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
        !(pins[b][w] == '0 && pin_dec[b][w] != '0 && pin_inc[b][w] == '0));

      // Pins never wrap
      a_pin_overflow :
      assert property (@(posedge clk) disable iff (!rst_n || clear) pins[b][w] != '1);
    end
  end

  // A miss takes only a line without pins
  for (genvar u = 0; u < 9; u++) begin : g_miss
    a_victim_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      miss_new[u] |-> (pins[miss_bank[u]][miss_way[u]] == '0));
  end

  // A fill lands on a line still waiting for it, unless the cache was cleared meanwhile
  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_valid && !draining |-> !line_ready[fill_bank][fill_way]);

endmodule

bind ntv_refc_tags ntv_refc_tags_check #(
    .PIN_W(PIN_W)
) u_tags_check (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .pins(pins),
    .pin_inc(pin_inc),
    .pin_dec(pin_dec),
    .miss_new(miss_new),
    .miss_bank(col_bank),
    .miss_way(col_victim_way),
    .fill_valid(fill_valid),
    .fill_bank(fill_bank),
    .fill_way(fill_way),
    .line_ready(line_ready),
    .draining(draining)
);
