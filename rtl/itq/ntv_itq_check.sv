// ntv_itq assertions
module ntv_itq_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pulse,
    input logic flush,
    input logic ready,
    input logic coef_word,
    input logic [7:0] wr_ptr,
    input logic [7:0] rd_ptr,
    input logic [5:0] load_count,
    input logic resid_wr_en,
    input logic [4:0] resid_wr_addr,
    input logic scaling_wr_en,
    input logic scaling_rd_en,
    input logic ring_rd_en,
    input logic write_pending,
    input logic block_wr,
    input logic block_rd,
    input logic core8_rows,
    input logic core8_columns,
    input logic core8_out
);

  // Pulses only come while the stage is ready
  a_pulse_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |-> ready);

  // Ready drops during reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !ready);

  // Residual rows stay inside the buffer
  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) resid_wr_en |-> resid_wr_addr < 5'd24);

  // No row is written once ready is back
  a_no_write_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !resid_wr_en);

  // A macroblock never carries more words than its largest record
  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n) load_count <= 6'(MB_MAX_COEFS / COEF_PAIRS_PER_WORD));

  // The scaling store has one port
  a_scaling_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(scaling_wr_en && scaling_rd_en));

  // A quad that completes under a read is written in the next cycle, which has no read
  a_quad_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_rd_en && write_pending));

  // Blocks are written during the load and read during the transform only
  a_block_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(block_wr && block_rd));

  a_read_gap :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ring_rd_en |=> !ring_rd_en);

  // Ring never holds more than its depth
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    coef_word |-> 8'(wr_ptr + 8'd1) != rd_ptr);

  // A flush or reset drops every block of the 8x8 core at once
  a_core8_dropped :
  assert property (@(posedge clk) (!rst_n || flush) |=> !core8_rows && !core8_columns && !core8_out);

endmodule

bind ntv_itq ntv_itq_check u_itq_check (
    .clk(clk),
    .rst_n(rst_n),
    .pulse(sync.itq_pulse),
    .flush(sync.flush),
    .ready(sync.itq_ready),
    .coef_word(coef_word),
    .wr_ptr(wr_ptr),
    .rd_ptr(rd_ptr),
    .load_count(load_count),
    .resid_wr_en(resid.wr_en),
    .resid_wr_addr(resid.wr_addr),
    .scaling_wr_en(scaling_wr_en),
    .scaling_rd_en(scaling_rd_en),
    .ring_rd_en(ring_rd_en),
    .write_pending(write_pending),
    .block_wr(block_wr),
    .block_rd(block_rd),
    .core8_rows(u_core8.valid != '0),
    .core8_columns(u_core8.column_active),
    .core8_out(u_core8.out_valid)
);
