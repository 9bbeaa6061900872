// Completion ring writer
module ntv_host_cpl
  import ntv_pkg::*;
#(
    localparam int unsigned RING_SIZE_W = 17,
    localparam int unsigned RING_IDX_W  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic stop,
    input addr_t cpl_base,
    input logic [RING_SIZE_W-1:0] cpl_size,
    input logic [RING_IDX_W-1:0] cpl_head,
    input logic ring_reset,
    output logic [RING_IDX_W-1:0] cpl_tail,
    output logic cpl_event,

    // PIC entries from ntv_dpb
    input logic pic_valid,
    output logic pic_ready,
    input cpl_entry_t pic,
    output logic pic_done,

    // DONE entries from the retire stage
    input logic done_valid,
    output logic done_ready,
    input cpl_entry_t done_entry,

    // Memory writes
    ntv_mem_wr_if.client cpl_wr,
    output logic busy
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [RING_IDX_W-1:0] index_mask;
  logic [RING_IDX_W-1:0] write_index;
  logic ring_full;
  logic live;
  logic active;

  assign index_mask = RING_IDX_W'(cpl_size - 1'b1);
  assign ring_full  = (((write_index + 1'b1) & index_mask) == cpl_head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign active = live && rst_n;

  // Writes in flight, oldest first
  logic [COUNT_W-1:0] in_flight;
  logic flight_in_ready;
  logic flight_pic;
  logic flight_valid;

  // Start a burst, PIC first when both wait, so that a FLUSH's DONE follows its pictures
  logic burst_valid;
  logic burst_second;
  logic burst_pic;
  cpl_entry_t burst_entry;
  logic [RING_IDX_W-1:0] burst_index;
  logic take_pic;
  logic take_done;
  logic can_start;
  logic discard;

  assign can_start = active && !stop && !burst_valid && (cpl_size != '0) && !ring_full &&
      flight_in_ready;
  assign take_pic = can_start && pic_valid;
  assign take_done = can_start && !pic_valid && done_valid;

  // After a fatal error PIC entries are taken and dropped so the front end can finish
  assign discard = active && stop && pic_valid && (in_flight == '0) && !burst_valid;
  assign pic_ready = take_pic || discard;
  assign done_ready = take_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid  <= 1'b0;
      burst_second <= 1'b0;
      write_index  <= '0;
    end else if (ring_reset) begin
      burst_valid  <= 1'b0;
      burst_second <= 1'b0;
      write_index  <= '0;
    end else begin
      if (take_pic || take_done) begin
        burst_valid  <= 1'b1;
        burst_second <= 1'b0;
        write_index  <= (write_index + 1'b1) & index_mask;
      end else if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        burst_second <= !cpl_wr.req_last;
        burst_valid  <= !cpl_wr.req_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_pic || take_done) begin
      burst_pic   <= take_pic;
      burst_entry <= take_pic ? pic : done_entry;
      burst_index <= write_index;
    end
  end

  // One entry per burst, in the half of the 64 bytes its index selects
  addr_t entry_addr;
  logic  entry_high;

  assign entry_addr = cpl_base + (addr_t'(burst_index) << 5);
  assign entry_high = entry_addr[5];
  assign cpl_wr.req_valid = burst_valid && active;
  assign cpl_wr.req_addr = {entry_addr[AXI_ADDR_W-1:6], 6'b0};
  assign cpl_wr.req_ctx = '0;
  assign cpl_wr.req_job = '0;
  assign cpl_wr.req_last = burst_second;
  assign cpl_wr.req_data = beat_t'(burst_entry);
  assign cpl_wr.req_strb = (burst_second == entry_high) ? '1 : '0;

  // Track writes in flight
  logic first_issue;

  assign first_issue = cpl_wr.req_valid && cpl_wr.req_ready && !burst_second;

  ntv_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_issue),
      .in_ready(flight_in_ready),
      .in_data(burst_pic),
      .out_valid(flight_valid),
      .out_ready(cpl_wr.rsp_valid),
      .out_data(flight_pic),
      .count(in_flight)
  );

  // Freeze the tail at the first failed entry, so software never reads past it
  logic failed;
  logic good_rsp;

  assign good_rsp = cpl_wr.rsp_valid && !cpl_wr.rsp_err && !failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_tail <= '0;
      cpl_event <= 1'b0;
      pic_done <= 1'b0;
      failed <= 1'b0;
    end else if (ring_reset) begin
      cpl_tail <= '0;
      cpl_event <= 1'b0;
      pic_done <= 1'b0;
      failed <= 1'b0;
    end else begin
      cpl_event <= good_rsp;
      // A failed PIC write still ends its picture, because the block is fatal and drains
      pic_done  <= (cpl_wr.rsp_valid && flight_pic) || discard;
      if (good_rsp) begin
        cpl_tail <= (cpl_tail + 1'b1) & index_mask;
      end
      if (cpl_wr.rsp_valid && cpl_wr.rsp_err) begin
        failed <= 1'b1;
      end
    end
  end

  assign busy = burst_valid || (in_flight != '0);

  // Unused
  logic unused;
  assign unused = ^{flight_valid, burst_entry.reserved, entry_addr[4:0]};

endmodule
