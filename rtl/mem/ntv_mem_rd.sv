// Memory read path
module ntv_mem_rd
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    // Clients
    input logic [NUM_RD_CLIENTS-1:0] req_valid,
    output logic [NUM_RD_CLIENTS-1:0] req_ready,
    input addr_t [NUM_RD_CLIENTS-1:0] req_addr,
    input ctx_t [NUM_RD_CLIENTS-1:0] req_ctx,
    input job_t [NUM_RD_CLIENTS-1:0] req_job,
    output logic [NUM_RD_CLIENTS-1:0] rsp_valid,
    output beat_t rsp_data,
    output logic rsp_last,
    output logic rsp_err,

    // AXI read channels
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output axi_id_t m_axi_arid,
    output addr_t m_axi_araddr,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input axi_id_t m_axi_rid,
    input beat_t m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,

    // Accepted and finished transactions
    output logic accept_valid,
    output ctx_t accept_ctx,
    output job_t accept_job,
    output logic accept_host,
    output logic finish_valid,
    output ctx_t finish_ctx,
    output job_t finish_job,
    output logic finish_host,
    output logic finish_err
);

  localparam int unsigned CLIENT_W = $clog2(NUM_RD_CLIENTS);
  localparam int unsigned COUNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned TAG_W = CTX_W + JOB_W;
  localparam int unsigned TAG_COUNT_W = $clog2(MAX_READS + 1);
  localparam int unsigned AR_W = AXI_ID_W + AXI_ADDR_W;
  localparam int unsigned REFC_RUN = 2;

  logic live;
  logic active;
  logic accept;
  logic [NUM_RD_CLIENTS-1:0] grant;
  logic [NUM_RD_CLIENTS-1:0] grant_next;
  logic [NUM_RD_CLIENTS-1:0] accept_vec;
  logic [CLIENT_W-1:0] accept_client;
  logic [CLIENT_W-1:0] rr_last;
  logic [1:0] refc_credit;
  logic [COUNT_W-1:0] outstanding;
  logic ar_in_ready;
  logic ar_out_valid;
  logic [AR_W-1:0] ar_in;
  logic [AR_W-1:0] ar_out;
  logic [$clog2(3)-1:0] ar_count;

  // Accept nothing from the first cycle of reset until one cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign active = live && rst_n;

  // Accept from the client granted last cycle
  assign req_ready = (active && !hold && ar_in_ready && (outstanding < COUNT_W'(MAX_READS))) ?
      grant : '0;
  assign accept_vec = req_valid & req_ready;
  assign accept = |accept_vec;

  always_comb begin
    accept_client = '0;
    for (int i = 0; i < NUM_RD_CLIENTS; i++) begin
      if (accept_vec[i]) begin
        accept_client = CLIENT_W'(i);
      end
    end
  end

  // Pick the next grant. ntv_refc takes up to two grants in a row, the others go round robin.
  always_comb begin
    logic [NUM_RD_CLIENTS-1:0] candidates;
    logic [NUM_RD_CLIENTS-1:0] others;
    logic found;
    logic [CLIENT_W:0] index;
    candidates = req_valid & ~accept_vec;
    others = candidates;
    others[RD_REFC] = 1'b0;
    grant_next = '0;
    found = 1'b0;
    index = '0;
    if (candidates[RD_REFC] && (refc_credit != '0 || others == '0)) begin
      grant_next[RD_REFC] = 1'b1;
    end else begin
      for (int step = 1; step <= NUM_RD_CLIENTS; step++) begin
        index = {1'b0, rr_last} + (CLIENT_W + 1)'(step);
        if (index >= (CLIENT_W + 1)'(NUM_RD_CLIENTS)) begin
          index = index - (CLIENT_W + 1)'(NUM_RD_CLIENTS);
        end
        if (!found && others[index[CLIENT_W-1:0]]) begin
          grant_next[index[CLIENT_W-1:0]] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant <= '0;
      rr_last <= '0;
      refc_credit <= 2'(REFC_RUN);
    end else begin
      grant <= grant_next;
      if (accept) begin
        if (accept_client == CLIENT_W'(RD_REFC)) begin
          refc_credit <= (refc_credit != '0) ? refc_credit - 1'b1 : '0;
        end else begin
          rr_last <= accept_client;
          refc_credit <= 2'(REFC_RUN);
        end
      end
    end
  end

  // Address queue in front of AR
  assign ar_in = {axi_id_t'(accept_client), req_addr[accept_client]};

  ntv_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(ar_in_ready),
      .in_data(ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready && rst_n),
      .out_data(ar_out),
      .count(ar_count)
  );

  assign m_axi_arvalid = ar_out_valid && rst_n;
  assign m_axi_arid = ar_out[AR_W-1-:AXI_ID_W];
  assign m_axi_araddr = ar_out[AXI_ADDR_W-1:0];

  // Register read data
  logic beat_valid;
  logic [CLIENT_W-1:0] beat_client;
  axi_id_t beat_id;
  logic beat_last;
  logic beat_err;
  beat_t beat_data;
  logic [NUM_RD_CLIENTS-1:0] burst_err;

  assign m_axi_rready = active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_id <= '0;
      beat_last <= 1'b0;
      beat_err <= 1'b0;
    end else begin
      beat_valid <= m_axi_rvalid && active;
      beat_id <= m_axi_rid;
      beat_last <= m_axi_rlast;
      beat_err <= m_axi_rresp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && active) begin
      beat_data <= m_axi_rdata;
    end
  end

  assign beat_client = CLIENT_W'(beat_id);

  // Route data to its client
  always_comb begin
    rsp_valid = '0;
    for (int i = 0; i < NUM_RD_CLIENTS; i++) begin
      rsp_valid[i] = beat_valid && (beat_id == AXI_ID_W'(i));
    end
  end
  assign rsp_data = beat_data;
  assign rsp_last = beat_last;
  assign rsp_err  = beat_err;

  // Remember an error on any beat of a burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_err <= '0;
    end else if (beat_valid) begin
      burst_err[beat_client] <= beat_last ? 1'b0 : (burst_err[beat_client] || beat_err);
    end
  end

  // Context and job of each outstanding read, per client
  logic [NUM_RD_CLIENTS-1:0][TAG_W-1:0] tag_head;
  logic [NUM_RD_CLIENTS-1:0] tag_pop;
  logic [NUM_RD_CLIENTS-1:0] tag_in_ready;
  logic [NUM_RD_CLIENTS-1:0] tag_out_valid;
  logic [NUM_RD_CLIENTS-1:0][TAG_COUNT_W-1:0] tag_count;

  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_tag
    assign tag_pop[c] = beat_valid && beat_last && (beat_id == AXI_ID_W'(c));

    ntv_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(MAX_READS)
    ) u_tag_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(accept_vec[c]),
        .in_ready(tag_in_ready[c]),
        .in_data({req_ctx[c], req_job[c]}),
        .out_valid(tag_out_valid[c]),
        .out_ready(tag_pop[c]),
        .out_data(tag_head[c]),
        .count(tag_count[c])
    );
  end

  // Count outstanding reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(accept) - COUNT_W'(finish_valid);
    end
  end

  // Report transactions to the status block
  assign accept_valid = accept;
  assign accept_ctx   = req_ctx[accept_client];
  assign accept_job   = req_job[accept_client];
  assign accept_host  = (accept_client == CLIENT_W'(RD_HOST_CMD));
  assign finish_valid = beat_valid && beat_last;
  assign finish_ctx   = tag_head[beat_client][TAG_W-1-:CTX_W];
  assign finish_job   = tag_head[beat_client][JOB_W-1:0];
  assign finish_host  = (beat_client == CLIENT_W'(RD_HOST_CMD));
  assign finish_err   = beat_err || burst_err[beat_client];

  // Unused FIFO outputs
  logic unused;
  assign unused = ^{ar_count, tag_in_ready, tag_out_valid, tag_count, m_axi_rresp[0]};

endmodule
