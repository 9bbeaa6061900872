// CABAC engine
module ntv_cabac
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_cabac_if.engine cabac
);

  localparam int unsigned LINES = 32;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);

  logic store_init_start;
  logic [1:0] store_init_table;
  qp_t store_init_qp;
  logic store_init_busy;
  logic [LINES-1:0] line_valid;
  logic [LINES-1:0][ROW_ADDR_W-1:0] line_tag;
  ctx_row_t [LINES-1:0] line_data;
  logic [1:0] update_en;
  cabac_ctx_t [1:0] update_ctx;
  ctx_state_t [1:0] update_value;
  logic fill_req;
  logic [ROW_ADDR_W-1:0] fill_row;
  logic [LINES-1:0] fill_keep;
  logic fill_busy;

  // Request control and decision loop
  ntv_cabac_core #(
      .LINES(LINES)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .cabac(cabac),
      .store_init_start(store_init_start),
      .store_init_table(store_init_table),
      .store_init_qp(store_init_qp),
      .store_init_busy(store_init_busy),
      .line_valid(line_valid),
      .line_tag(line_tag),
      .line_data(line_data),
      .update_en(update_en),
      .update_ctx(update_ctx),
      .update_value(update_value),
      .fill_req(fill_req),
      .fill_row(fill_row),
      .fill_keep(fill_keep),
      .fill_busy(fill_busy)
  );

  // Context RAM and flop cache
  ntv_cabac_store #(
      .LINES(LINES)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(store_init_start),
      .init_table(store_init_table),
      .init_qp(store_init_qp),
      .init_busy(store_init_busy),
      .line_valid(line_valid),
      .line_tag(line_tag),
      .line_data(line_data),
      .update_en(update_en),
      .update_ctx(update_ctx),
      .update_value(update_value),
      .fill_req(fill_req),
      .fill_row(fill_row),
      .fill_keep(fill_keep),
      .fill_busy(fill_busy)
  );

endmodule
