// Syntax ring invariants
module ntv_mbsyn_ringwr_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ctx_entry_t [NUM_CTX-1:0] ctx_entry,
    input logic held_valid,
    input addr_t addr,
    input logic issue,
    input ctx_t ctx,
    input logic [31:0] offset,
    input logic pair,
    input logic [31:0] size,
    input logic [NUM_CTX-1:0][31:0] rd_ptr,
    input logic [NUM_CTX-1:0][31:0] wr_ptr,
    input logic rsp_valid,
    input logic pending_valid,
    input logic clear
);

  // Published words not yet read by the back end
  function automatic logic unread(input logic [31:0] word, input logic [31:0] read,
                                  input logic [31:0] write);
    if (read <= write) begin
      return (word >= read) && (word < write);
    end
    return (word >= read) || (word < write);
  endfunction

  logic [31:0] second;
  assign second = (offset + 32'(RING_WORD_BYTES) >= size) ? '0 : (offset + 32'(RING_WORD_BYTES));

  // A write never lands on a word the back end has yet to read
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !unread(
      offset, rd_ptr[ctx], wr_ptr[ctx]
  ) && !(pair && unread(
      second, rd_ptr[ctx], wr_ptr[ctx]
  )));

  // The held address and ring size match the context table, which stays put under a job
  addr_t table_addr;
  logic [31:0] table_size;

  always_comb begin
    table_addr = ctx_entry[ctx].ibuf_base + addr_t'(IBUF_RING_OFFSET) + addr_t'(offset);
    table_addr[5:0] = '0;
    table_size = (ctx_entry[ctx].ibuf_bytes - IBUF_RING_OFFSET) & ~32'(RING_WORD_BYTES - 1);
  end

  a_table_current :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> (addr == table_addr) &&
      (size == table_size));

  // A write never leaves the ring
  a_inside_ring :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> offset < size);

  // Every response belongs to an outstanding burst
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending_valid);

  // Write pointers move only on responses and context resets
  a_pointer_on_response :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_valid && !clear |=> $stable(wr_ptr));

endmodule

bind ntv_mbsyn_ringwr ntv_mbsyn_ringwr_check u_ringwr_check (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_entry(ctx_entry),
    .held_valid(held_valid),
    .addr(held_addr),
    .issue(issue_first),
    .ctx(held.ctx),
    .offset(held.offset),
    .pair(pair),
    .size(held_size),
    .rd_ptr(rd_ptr),
    .wr_ptr(wr_ptr),
    .rsp_valid(rsp_valid),
    .pending_valid(pending_valid),
    .clear(clear)
);
