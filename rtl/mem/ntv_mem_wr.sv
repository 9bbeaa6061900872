// Memory write path and write guard
module ntv_mem_wr
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    // Clients
    input  logic  [NUM_WR_CLIENTS-1:0] req_valid,
    output logic  [NUM_WR_CLIENTS-1:0] req_ready,
    input  addr_t [NUM_WR_CLIENTS-1:0] req_addr,
    input  ctx_t  [NUM_WR_CLIENTS-1:0] req_ctx,
    input  job_t  [NUM_WR_CLIENTS-1:0] req_job,
    input  beat_t [NUM_WR_CLIENTS-1:0] req_data,
    input  strb_t [NUM_WR_CLIENTS-1:0] req_strb,
    input  logic  [NUM_WR_CLIENTS-1:0] req_last,
    output logic  [NUM_WR_CLIENTS-1:0] rsp_valid,
    output logic  [NUM_WR_CLIENTS-1:0] rsp_err,

    // Buffers of every context and the completion ring
    input ctx_entry_t [NUM_CTX-1:0] ctx_entry,
    input addr_t cpl_base,
    input logic [31:0] cpl_bytes,

    // AXI write channels
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output axi_id_t m_axi_awid,
    output addr_t m_axi_awaddr,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output beat_t m_axi_wdata,
    output strb_t m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input axi_id_t m_axi_bid,
    input logic [1:0] m_axi_bresp,

    // Accepted and finished transactions
    output logic accept_valid,
    output ctx_t accept_ctx,
    output job_t accept_job,
    output logic accept_host,
    output logic finish_valid,
    output ctx_t finish_ctx,
    output job_t finish_job,
    output logic finish_host,
    output logic finish_err,
    output logic drop_valid,
    output ctx_t drop_ctx,
    output job_t drop_job,
    output logic drop_host,
    output logic guard_fault
);

  localparam int unsigned CLIENT_W = $clog2(NUM_WR_CLIENTS);
  localparam int unsigned COUNT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned TAG_W = CTX_W + JOB_W;
  localparam int unsigned BEAT_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned SIZE_W = AXI_ADDR_W + 1;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned ORDER_DEPTH = 4;

  typedef enum logic [1:0] {
    REGION_CPL,
    REGION_IBUF,
    REGION_DPB
  } region_e;

  logic live;
  logic active;
  logic [NUM_WR_CLIENTS-1:0] grant;
  logic [CLIENT_W-1:0] grant_client;
  logic [CLIENT_W-1:0] rr_last;
  logic second_beat;
  logic [COUNT_W-1:0] outstanding;
  logic [NUM_WR_CLIENTS-1:0] accept_vec;
  logic beat_accept;
  logic first_accept;
  logic last_accept;
  logic data_in_ready;
  logic check_in_ready;

  // Accept nothing from the first cycle of reset until one cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign active = live && rst_n;

  // Take both beats of the granted client
  assign req_ready = (active && data_in_ready && (second_beat || (check_in_ready && !hold))) ?
      grant : '0;
  assign accept_vec = req_valid & req_ready;
  assign beat_accept = |accept_vec;
  assign first_accept = beat_accept && !second_beat;
  assign last_accept = beat_accept && second_beat;

  always_comb begin
    grant_client = '0;
    for (int i = 0; i < NUM_WR_CLIENTS; i++) begin
      if (grant[i]) begin
        grant_client = CLIENT_W'(i);
      end
    end
  end

  // Round robin over the clients that wait, from the one after the last grant
  function automatic logic [NUM_WR_CLIENTS-1:0] pick(input logic [NUM_WR_CLIENTS-1:0] candidates,
                                                     input logic [CLIENT_W-1:0] last);
    logic [NUM_WR_CLIENTS-1:0] result;
    logic found;
    logic [CLIENT_W:0] index;
    result = '0;
    found  = 1'b0;
    for (int step = 1; step <= NUM_WR_CLIENTS; step++) begin
      index = {1'b0, last} + (CLIENT_W + 1)'(step);
      if (index >= (CLIENT_W + 1)'(NUM_WR_CLIENTS)) begin
        index = index - (CLIENT_W + 1)'(NUM_WR_CLIENTS);
      end
      if (!found && candidates[index[CLIENT_W-1:0]]) begin
        result[index[CLIENT_W-1:0]] = 1'b1;
        found = 1'b1;
      end
    end
    return result;
  endfunction

  // Hold the grant for a whole burst and choose the next one on its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant <= '0;
      rr_last <= '0;
      second_beat <= 1'b0;
    end else begin
      if (first_accept) begin
        second_beat <= 1'b1;
      end
      if (last_accept) begin
        second_beat <= 1'b0;
        rr_last <= grant_client;
        grant <= (outstanding < COUNT_W'(MAX_WRITES)) ? pick(req_valid & ~grant, grant_client) : '0;
      end else if (grant == '0 && outstanding < COUNT_W'(MAX_WRITES)) begin
        grant <= pick(req_valid, rr_last);
      end
    end
  end

  // Beat store
  logic [BEAT_W-1:0] data_out;
  logic data_out_valid;
  logic data_pop;
  logic [$clog2(DATA_DEPTH+1)-1:0] data_count;

  ntv_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_accept),
      .in_ready(data_in_ready),
      .in_data({req_last[grant_client], req_strb[grant_client], req_data[grant_client]}),
      .out_valid(data_out_valid),
      .out_ready(data_pop),
      .out_data(data_out),
      .count(data_count)
  );

  // Latch the burst for the guard
  logic check_valid;
  addr_t check_addr;
  ctx_t check_ctx;
  job_t check_job;
  logic [CLIENT_W-1:0] check_client;
  ctx_entry_t check_entry;
  logic limit_valid;
  addr_t limit_addr;
  ctx_t limit_ctx;
  job_t limit_job;
  logic [CLIENT_W-1:0] limit_client;
  addr_t limit_base;
  logic [SIZE_W-1:0] limit_size;
  logic limit_open;
  logic issue_valid;
  addr_t issue_addr;
  ctx_t issue_ctx;
  job_t issue_job;
  logic [CLIENT_W-1:0] issue_client;
  logic issue_ok;
  logic issue_done;
  logic limit_advance;
  logic issue_advance;

  assign issue_advance  = !issue_valid || issue_done;
  assign limit_advance  = !limit_valid || issue_advance;
  assign check_in_ready = !check_valid || limit_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else if (check_in_ready) begin
      check_valid <= first_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (first_accept) begin
      check_addr <= req_addr[grant_client];
      check_ctx <= req_ctx[grant_client];
      check_job <= req_job[grant_client];
      check_client <= grant_client;
      check_entry <= ctx_entry[req_ctx[grant_client]];
    end
  end

  // Look up the region base and size of the client
  function automatic region_e region_of(input logic [CLIENT_W-1:0] client);
    case (int'(client))
      WR_HOST_CPL: return REGION_CPL;
      WR_NAL_PS, WR_MBSYN_REC: return REGION_IBUF;
      default: return REGION_DPB;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_valid <= 1'b0;
    end else if (limit_advance) begin
      limit_valid <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (limit_advance && check_valid) begin
      limit_addr <= check_addr;
      limit_ctx <= check_ctx;
      limit_job <= check_job;
      limit_client <= check_client;
      case (region_of(
          check_client
      ))
        REGION_CPL: begin
          limit_base <= cpl_base;
          limit_size <= SIZE_W'(cpl_bytes);
          limit_open <= 1'b1;
        end
        REGION_IBUF: begin
          limit_base <= check_entry.ibuf_base;
          limit_size <= SIZE_W'(check_entry.ibuf_bytes);
          limit_open <= check_entry.open;
        end
        default: begin
          limit_base <= check_entry.dpb_base;
          limit_size <= SIZE_W'(check_entry.slots) * SIZE_W'(check_entry.slot_bytes);
          limit_open <= check_entry.open;
        end
      endcase
    end
  end

  // Check that the whole burst lies inside the region
  logic [SIZE_W-1:0] limit_offset;
  logic limit_inside;

  assign limit_offset = SIZE_W'(limit_addr) - SIZE_W'(limit_base);
  assign limit_inside = limit_open && (limit_addr >= limit_base) &&
      (limit_offset + SIZE_W'(BURST_BYTES) <= limit_size);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else if (issue_advance) begin
      issue_valid <= limit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_advance && limit_valid) begin
      issue_addr <= limit_addr;
      issue_ctx <= limit_ctx;
      issue_job <= limit_job;
      issue_client <= limit_client;
      issue_ok <= limit_inside;
    end
  end

  // Issue the address, or drop the write once its client has nothing outstanding
  logic order_in_ready;
  logic order_out_valid;
  logic order_drop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [NUM_WR_CLIENTS-1:0][TAG_W-1:0] tag_head;
  logic [NUM_WR_CLIENTS-1:0] tag_push;
  logic [NUM_WR_CLIENTS-1:0] tag_pop;
  logic [NUM_WR_CLIENTS-1:0] tag_in_ready;
  logic [NUM_WR_CLIENTS-1:0] tag_out_valid;
  logic [NUM_WR_CLIENTS-1:0][COUNT_W-1:0] tag_count;
  logic drop_now;

  assign m_axi_awvalid = issue_valid && issue_ok && order_in_ready && rst_n;
  assign m_axi_awid = axi_id_t'(issue_client);
  assign m_axi_awaddr = issue_addr;
  assign drop_now = issue_valid && !issue_ok && order_in_ready && rst_n &&
      (tag_count[issue_client] == '0);
  assign issue_done = (m_axi_awvalid && m_axi_awready) || drop_now;

  ntv_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_done),
      .in_ready(order_in_ready),
      .in_data(drop_now),
      .out_valid(order_out_valid),
      .out_ready(data_pop && data_out[BEAT_W-1]),
      .out_data(order_drop),
      .count(order_count)
  );

  // Send data in address order. A dropped burst leaves the store unseen.
  assign m_axi_wvalid = order_out_valid && !order_drop && data_out_valid && rst_n;
  assign m_axi_wdata = data_out[AXI_DATA_W-1:0];
  assign m_axi_wstrb = data_out[AXI_DATA_W+:AXI_STRB_W];
  assign m_axi_wlast = data_out[BEAT_W-1];
  assign data_pop = order_out_valid && data_out_valid && rst_n && (order_drop || m_axi_wready);

  // Register write responses
  logic resp_valid;
  logic [CLIENT_W-1:0] resp_client;
  axi_id_t resp_id;
  logic resp_err;
  logic [NUM_WR_CLIENTS-1:0] dropped;

  assign m_axi_bready = active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
      resp_id <= '0;
      resp_err <= 1'b0;
      dropped <= '0;
    end else begin
      resp_valid <= m_axi_bvalid && active;
      resp_id <= m_axi_bid;
      resp_err <= m_axi_bresp[1];
      dropped <= '0;
      if (drop_now) begin
        dropped[issue_client] <= 1'b1;
      end
    end
  end

  assign resp_client = CLIENT_W'(resp_id);

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client
    assign tag_push[c]  = m_axi_awvalid && m_axi_awready && (issue_client == CLIENT_W'(c));
    assign tag_pop[c]   = resp_valid && (resp_id == AXI_ID_W'(c));
    assign rsp_valid[c] = tag_pop[c] || dropped[c];
    assign rsp_err[c]   = dropped[c] || resp_err;

    ntv_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(MAX_WRITES)
    ) u_tag_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(tag_push[c]),
        .in_ready(tag_in_ready[c]),
        .in_data({issue_ctx, issue_job}),
        .out_valid(tag_out_valid[c]),
        .out_ready(tag_pop[c]),
        .out_data(tag_head[c]),
        .count(tag_count[c])
    );
  end

  // Count writes from the first beat to the response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(first_accept) - COUNT_W'(finish_valid) -
          COUNT_W'(drop_valid);
    end
  end

  // Report transactions to the status block
  assign accept_valid = first_accept;
  assign accept_ctx = req_ctx[grant_client];
  assign accept_job = req_job[grant_client];
  assign accept_host = (grant_client == CLIENT_W'(WR_HOST_CPL));
  assign finish_valid = resp_valid;
  assign finish_ctx = tag_head[resp_client][TAG_W-1-:CTX_W];
  assign finish_job = tag_head[resp_client][JOB_W-1:0];
  assign finish_host = (resp_client == CLIENT_W'(WR_HOST_CPL));
  assign finish_err = resp_err;
  assign drop_valid = drop_now;
  assign drop_ctx = issue_ctx;
  assign drop_job = issue_job;
  assign drop_host = (issue_client == CLIENT_W'(WR_HOST_CPL));
  assign guard_fault = drop_now;

  // Unused FIFO outputs
  logic unused;
  assign unused = ^{data_count, order_count, tag_in_ready, tag_out_valid, m_axi_bresp[0]};

endmodule
