// Temporal direct list 0 table
module ntv_mvp_scale
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Two list 0 entries per word, words in index order
    input logic in_valid,
    input logic [3:0] in_word,
    input ref_fact_t [1:0] in_fact,
    input logic [5:0] num_ref_l0,
    input poc_t poc_current,
    input poc_t poc_col,

    output logic busy,
    output l0_entry_t [MAX_REFS-1:0] table_out
);

  localparam int unsigned PRODUCT_W = 8 + TX_W + 1;

  typedef struct packed {
    logic valid;
    logic [4:0] index;
    parity_e parity;
    serial_t serial;
    logic copy;
  } key_t;

  // Stage 1: distances
  logic s1_valid;
  key_t [1:0] s1_key;
  logic signed [7:0] s1_tb[2];
  logic signed [7:0] s1_td[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      logic [4:0] index;
      logic signed [7:0] td;
      index = {in_word, 1'(e)};
      td = clip_distance(poc_col, in_fact[e].poc);
      s1_key[e].valid <= in_fact[e].valid && (6'(index) < num_ref_l0);
      s1_key[e].index <= index;
      s1_key[e].parity <= in_fact[e].parity;
      s1_key[e].serial <= in_fact[e].serial;
      s1_key[e].copy <= in_fact[e].long_term || (td == '0);
      s1_td[e] <= td;
      s1_tb[e] <= clip_distance(poc_current, in_fact[e].poc);
    end
  end

  // Stage 2: tx from the table, with the sign of td
  logic s2_valid;
  key_t [1:0] s2_key;
  logic signed [7:0] s2_tb[2];
  logic signed [TX_W:0] s2_tx[2];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      logic [7:0] magnitude;
      logic signed [TX_W:0] tx;
      magnitude = s1_td[e][7] ? 8'(-s1_td[e]) : 8'(s1_td[e]);
      tx = (magnitude == '0) ? '0 : $signed({1'b0, TX_ROM[7'(magnitude-8'd1)]});
      s2_key[e] <= s1_key[e];
      s2_tb[e]  <= s1_tb[e];
      s2_tx[e]  <= s1_td[e][7] ? -tx : tx;
    end
  end

  // Stage 3: DistScaleFactor into the table
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      table_out <= '0;
    end else if (s2_valid) begin
      for (int e = 0; e < 2; e++) begin
        logic signed [PRODUCT_W-1:0] product;
        logic signed [PRODUCT_W-1:0] rounded;
        logic signed [  SCALE_W-1:0] scale;
        product = PRODUCT_W'(s2_tb[e]) * PRODUCT_W'(s2_tx[e]);
        rounded = (product + PRODUCT_W'(32)) >>> 6;
        if (rounded < -PRODUCT_W'(1024)) begin
          scale = -SCALE_W'(1024);
        end else if (rounded > PRODUCT_W'(1023)) begin
          scale = SCALE_W'(1023);
        end else begin
          scale = rounded[SCALE_W-1:0];
        end
        table_out[s2_key[e].index].valid  <= s2_key[e].valid;
        table_out[s2_key[e].index].parity <= s2_key[e].parity;
        table_out[s2_key[e].index].serial <= s2_key[e].serial;
        table_out[s2_key[e].index].copy   <= s2_key[e].copy;
        table_out[s2_key[e].index].scale  <= scale;
      end
    end
  end

  assign busy = s1_valid || s2_valid;

endmodule
