// Command ring fetch
module ntv_host_fetch
  import ntv_pkg::*;
#(
    localparam int unsigned RING_SIZE_W = 17,
    localparam int unsigned RING_IDX_W = 16,
    localparam int unsigned ENTRY_W = $bits(cmd_entry_t)
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input addr_t cmd_base,
    input logic [RING_SIZE_W-1:0] cmd_size,
    input logic [RING_IDX_W-1:0] cmd_tail,
    input logic ring_reset,
    output logic [RING_IDX_W-1:0] cmd_head,

    // Memory reads
    ntv_mem_rd_if.client cmd_rd,

    // Fetched entries in ring order
    output logic entry_valid,
    input logic entry_ready,
    output cmd_entry_t entry,
    output logic busy,
    output logic reading
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [RING_IDX_W-1:0] fetch_index;
  logic [RING_IDX_W-1:0] index_mask;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] stored;
  logic issue;
  logic beat_second;
  beat_t first_beat;
  logic entry_done;
  logic entry_err;
  logic store_in_ready;

  assign index_mask = RING_IDX_W'(cmd_size - 1'b1);

  // Read the next entry while there is room for it. A read already offered stays offered until
  // it is taken, also when the enable is cleared or the fatal status is set, because a request
  // may not be withdrawn. Its entry then counts as fetched.
  logic offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
    end else begin
      offered <= cmd_rd.req_valid && !cmd_rd.req_ready;
    end
  end

  assign cmd_rd.req_valid = rst_n && (offered || (run && (cmd_size != '0) &&
      (fetch_index != cmd_tail) && ((in_flight + stored) < COUNT_W'(DEPTH))));
  assign cmd_rd.req_addr = cmd_base + (addr_t'(fetch_index) << 6);
  assign cmd_rd.req_ctx = '0;
  assign cmd_rd.req_job = '0;
  assign issue = cmd_rd.req_valid && cmd_rd.req_ready;

  // Collect both beats of an entry
  assign entry_done = cmd_rd.rsp_valid && cmd_rd.rsp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_second <= 1'b0;
      entry_err   <= 1'b0;
    end else if (cmd_rd.rsp_valid) begin
      beat_second <= !cmd_rd.rsp_last;
      entry_err   <= cmd_rd.rsp_last ? 1'b0 : cmd_rd.rsp_err;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_rd.rsp_valid && !cmd_rd.rsp_last) begin
      first_beat <= cmd_rd.rsp_data;
    end
  end

  // Move the head when an entry has arrived without error. A read already issued behind a
  // failed entry can still return good data, and it must not move the head past the failure.
  logic good_entry;
  logic entry_failed;

  assign good_entry = entry_done && !entry_err && !cmd_rd.rsp_err && !entry_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_failed <= 1'b0;
    end else if (ring_reset) begin
      entry_failed <= 1'b0;
    end else if (entry_done && (entry_err || cmd_rd.rsp_err)) begin
      entry_failed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index <= '0;
      cmd_head <= '0;
      in_flight <= '0;
    end else if (ring_reset) begin
      fetch_index <= '0;
      cmd_head <= '0;
      in_flight <= '0;
    end else begin
      if (issue) begin
        fetch_index <= (fetch_index + 1'b1) & index_mask;
      end
      if (good_entry) begin
        cmd_head <= (cmd_head + 1'b1) & index_mask;
      end
      in_flight <= in_flight + COUNT_W'(issue) - COUNT_W'(entry_done);
    end
  end

  // Store good entries. A failed read is not stored because the block stops on it.
  logic [ENTRY_W-1:0] store_out;

  ntv_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(good_entry),
      .in_ready(store_in_ready),
      .in_data({cmd_rd.rsp_data, first_beat}),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data(store_out),
      .count(stored)
  );

  assign entry = cmd_entry_t'(store_out);
  assign busy = offered || (in_flight != '0) || (stored != '0);
  assign reading = offered || (in_flight != '0);

  // Unused
  logic unused;
  assign unused = ^{store_in_ready, beat_second};

endmodule
