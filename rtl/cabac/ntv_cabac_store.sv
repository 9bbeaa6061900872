// CABAC context store and flop cache
module ntv_cabac_store
  import ntv_pkg::*;
  import ntv_cabac_pkg::*;
#(
    parameter int unsigned LINES = 16,
    localparam int unsigned LINE_W = $clog2(LINES),
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // Slice initialization
    input logic init_start,
    input logic [1:0] init_table,
    input qp_t init_qp,
    output logic init_busy,

    // Cache contents for the lookups
    output logic [LINES-1:0] line_valid,
    output logic [LINES-1:0][ROW_ADDR_W-1:0] line_tag,
    output ctx_row_t [LINES-1:0] line_data,

    // Updated contexts, at most two per cycle, both cached
    input logic [1:0] update_en,
    input cabac_ctx_t [1:0] update_ctx,
    input ctx_state_t [1:0] update_value,

    // Row fill; keep marks lines the current request still needs
    input logic fill_req,
    input logic [ROW_ADDR_W-1:0] fill_row,
    input logic [LINES-1:0] fill_keep,
    output logic fill_busy
);

  localparam int unsigned MN_W = 16 * ROW_CTXS;

  typedef enum logic [1:0] {
    ST_READY,
    ST_INIT,
    ST_FILL
  } store_state_e;

  store_state_e state;
  logic [ROW_ADDR_W-1:0] init_row;
  logic [1:0] init_table_q;
  qp_t init_qp_q;
  logic [LINES-1:0] line_dirty;
  logic [LINE_W-1:0] fill_line;
  logic [ROW_ADDR_W-1:0] fill_row_q;
  logic [LINE_W-1:0] replace_ptr;

  logic [MN_W-1:0] rom_mn;
  ctx_row_t init_value;
  logic ram_wr_en;
  logic [ROW_ADDR_W-1:0] ram_wr_addr;
  ctx_row_t ram_wr_data;
  logic ram_rd_en;
  ctx_row_t ram_rd_data;
  logic [LINE_W-1:0] victim;
  logic start_fill;

  assign fill_busy  = (state != ST_READY);

  // Release the engine while the last row is written, so a fill reads it next cycle
  assign init_busy  = (state == ST_INIT) && (init_row != ROW_ADDR_W'(ROWS - 1));
  assign start_fill = (state == ST_READY) && fill_req && !init_start;

  // Initialization values of one row
  ntv_cabac_init_rom u_rom (
      .table_sel(init_table_q),
      .row(init_row),
      .mn(rom_mn)
  );

  always_comb begin
    int signed   product;
    int signed   pre_state;
    int unsigned slice_qp;
    slice_qp = (init_qp_q > 6'd51) ? 51 : int'(init_qp_q);
    for (int ctx = 0; ctx < ROW_CTXS; ctx++) begin
      product   = int'($signed(rom_mn[16*ctx+8+:8])) * int'(slice_qp);
      pre_state = (product >>> 4) + int'($signed(rom_mn[16*ctx+:8]));
      if (pre_state < 1) pre_state = 1;
      if (pre_state > 126) pre_state = 126;
      if (pre_state <= 63) begin
        init_value[ctx].state = STATE_W'(63 - pre_state);
        init_value[ctx].mps   = 1'b0;
      end else begin
        init_value[ctx].state = STATE_W'(pre_state - 64);
        init_value[ctx].mps   = 1'b1;
      end
    end
  end

  // Pick a victim that is neither needed nor, if possible, valid
  always_comb begin
    logic [LINES-1:0] free_lines;
    logic [2*LINES-1:0] doubled;
    logic found;
    victim = replace_ptr;
    found = 1'b0;
    free_lines = ~fill_keep & ~line_valid;
    for (int line = 0; line < LINES; line++) begin
      if (!found && free_lines[line]) begin
        victim = LINE_W'(line);
        found  = 1'b1;
      end
    end
    doubled = {~fill_keep, ~fill_keep} >> replace_ptr;
    for (int step = 0; step < LINES; step++) begin
      if (!found && doubled[step]) begin
        victim = (int'(replace_ptr) + step >= LINES) ? LINE_W'(int'(replace_ptr) + step - LINES) :
            LINE_W'(int'(replace_ptr) + step);
        found = 1'b1;
      end
    end
  end

  // Context RAM, one row of eight contexts per word
  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = init_row;
    ram_wr_data = init_value;
    if (state == ST_INIT) begin
      ram_wr_en = 1'b1;
    end else if (start_fill && line_valid[victim] && line_dirty[victim]) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = line_tag[victim];
      ram_wr_data = line_data[victim];
    end
  end

  assign ram_rd_en = start_fill;

  ntv_ram_1r1w #(
      .WIDTH(ROW_CTXS * ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(fill_row),
      .rd_data(ram_rd_data)
  );

  // Sequence initialization and fills
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_READY;
      init_row <= '0;
      init_table_q <= '0;
      init_qp_q <= '0;
      fill_line <= '0;
      fill_row_q <= '0;
      replace_ptr <= '0;
    end else begin
      case (state)
        ST_INIT: begin
          init_row <= init_row + 1'b1;
          if (init_row == ROW_ADDR_W'(ROWS - 1)) begin
            state <= ST_READY;
          end
        end
        ST_FILL: begin
          state <= ST_READY;
        end
        default: begin
          if (init_start) begin
            state <= ST_INIT;
            init_row <= '0;
            init_table_q <= init_table;
            init_qp_q <= init_qp;
          end else if (start_fill) begin
            state <= ST_FILL;
            fill_line <= victim;
            fill_row_q <= fill_row;
            replace_ptr <= (victim == LINE_W'(LINES - 1)) ? '0 : victim + 1'b1;
          end
        end
      endcase
    end
  end

  // Cache lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
      line_dirty <= '0;
    end else if (init_start) begin
      line_valid <= '0;
      line_dirty <= '0;
    end else if (start_fill) begin
      line_valid[victim] <= 1'b0;
      line_dirty[victim] <= 1'b0;
    end else if (state == ST_FILL) begin
      line_valid[fill_line] <= 1'b1;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        for (int port = 0; port < 2; port++) begin
          if (update_en[port] && line_valid[line] &&
              (line_tag[line] == update_ctx[port][CABAC_CTX_W-1:3])) begin
            line_dirty[line] <= 1'b1;
          end
        end
      end
    end
  end

  // Line tags and data
  always_ff @(posedge clk) begin
    if (state == ST_FILL) begin
      line_tag[fill_line]  <= fill_row_q;
      line_data[fill_line] <= ram_rd_data;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        for (int port = 0; port < 2; port++) begin
          if (update_en[port] && line_valid[line] &&
              (line_tag[line] == update_ctx[port][CABAC_CTX_W-1:3])) begin
            line_data[line][update_ctx[port][2:0]] <= update_value[port];
          end
        end
      end
    end
  end

endmodule
