// AXI4-Lite master model
module ntv_axil_master_bfm #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input logic clk,
    output logic awvalid,
    input logic awready,
    output logic [ADDR_W-1:0] awaddr,
    output logic [2:0] awprot,
    output logic wvalid,
    input logic wready,
    output logic [DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    input logic bvalid,
    output logic bready,
    input logic [1:0] bresp,
    output logic arvalid,
    input logic arready,
    output logic [ADDR_W-1:0] araddr,
    output logic [2:0] arprot,
    input logic rvalid,
    output logic rready,
    input logic [DATA_W-1:0] rdata,
    input logic [1:0] rresp
);

  // Response of the last access, for tests that check SLVERR
  logic [1:0] last_resp;

  // Cycles a task waits for a handshake before it reports a hang
  int unsigned timeout_cycles = 10000;
  int unsigned errors = 0;

  // Accesses from several processes are served in arrival order
  int unsigned ticket_next = 0;
  int unsigned ticket_serving = 0;

  initial begin
    awvalid = 1'b0;
    awaddr = '0;
    awprot = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    rready = 1'b0;
    last_resp = '0;
  end

  // Write one register; address and data are offered together
  task automatic write_access(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                              input logic [DATA_W/8-1:0] strb);
    bit aw_done;
    bit w_done;
    bit aw_take;
    bit w_take;
    int unsigned waited;
    @(posedge clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    aw_done = 0;
    w_done  = 0;
    waited  = 0;

    // Handshakes are sampled mid-cycle and take effect on the next edge
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      aw_take = awvalid && awready;
      w_take  = wvalid && wready;
      @(posedge clk);
      if (aw_take) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (w_take) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      waited++;
      if (waited > timeout_cycles) begin
        $error("axil_write 0x%03h: no address or data handshake", addr);
        errors++;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b0;
        return;
      end
    end

    // Wait for the response
    waited = 0;
    forever begin
      @(negedge clk);
      if (bvalid) break;
      waited++;
      if (waited > timeout_cycles) begin
        $error("axil_write 0x%03h: no response", addr);
        errors++;
        break;
      end
    end
    last_resp = bresp;
    @(posedge clk);
    bready <= 1'b0;
  endtask

  // Read one register
  task automatic read_access(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    int unsigned waited;
    bit take;
    @(posedge clk);
    araddr  <= addr;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    waited = 0;
    forever begin
      @(negedge clk);
      take = arvalid && arready;
      @(posedge clk);
      if (take) break;
      waited++;
      if (waited > timeout_cycles) begin
        $error("axil_read 0x%03h: no address handshake", addr);
        errors++;
        arvalid <= 1'b0;
        rready  <= 1'b0;
        data = '0;
        return;
      end
    end
    arvalid <= 1'b0;

    // Wait for the data
    waited = 0;
    data   = '0;
    forever begin
      @(negedge clk);
      if (rvalid) break;
      waited++;
      if (waited > timeout_cycles) begin
        $error("axil_read 0x%03h: no data", addr);
        errors++;
        break;
      end
    end
    data = rdata;
    last_resp = rresp;
    @(posedge clk);
    rready <= 1'b0;
  endtask

  // Public tasks
  task automatic axil_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [DATA_W/8-1:0] strb = '1);
    int unsigned ticket;
    ticket = ticket_next++;
    while (ticket_serving != ticket) @(posedge clk);
    write_access(addr, data, strb);
    ticket_serving++;
  endtask

  task automatic axil_read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    int unsigned ticket;
    ticket = ticket_next++;
    while (ticket_serving != ticket) @(posedge clk);
    read_access(addr, data);
    ticket_serving++;
  endtask

endmodule
