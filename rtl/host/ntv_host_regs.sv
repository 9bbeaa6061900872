// Host register block
module ntv_host_regs
  import ntv_pkg::*;
#(
    localparam int unsigned RING_SIZE_W = 17,
    localparam int unsigned RING_IDX_W  = 16
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,

    // Ring configuration
    output logic enable,
    output addr_t cmd_base,
    output logic [RING_SIZE_W-1:0] cmd_size,
    output logic [RING_IDX_W-1:0] cmd_tail,
    input logic [RING_IDX_W-1:0] cmd_head,
    output logic cmd_ring_reset,
    output addr_t cpl_base,
    output logic [RING_SIZE_W-1:0] cpl_size,
    output logic [RING_IDX_W-1:0] cpl_head,
    input logic [RING_IDX_W-1:0] cpl_tail,
    output logic cpl_ring_reset,

    // Status
    input  logic   cpl_event,
    input  logic   fatal_event,
    input  fatal_e fatal_cause_in,
    output logic   fatal,
    input  logic   idle
);

  localparam int unsigned IRQ_W = 3;

  logic live;
  logic active;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  fatal_e fatal_cause;
  logic idle_seen;

  // Accept nothing from the first cycle of reset until one cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign active = live && rst_n;

  // Take address and data together, one access at a time
  logic write_take;
  logic [AXIL_DATA_W-1:0] strobe_mask;
  logic [AXIL_DATA_W-1:0] old_value;
  logic [AXIL_DATA_W-1:0] new_value;
  logic write_mapped;
  logic size_legal;
  logic config_open;

  assign write_take = active && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid;
  assign s_axil_awready = write_take;
  assign s_axil_wready = write_take;

  always_comb begin
    for (int i = 0; i < AXIL_DATA_W / 8; i++) begin
      strobe_mask[8*i+:8] = {8{s_axil_wstrb[i]}};
    end
  end

  // Merge the strobed bytes into the current value
  logic [AXIL_DATA_W-1:0] read_value;
  logic read_mapped;

  function automatic logic [AXIL_DATA_W-1:0] register_value(input logic [AXIL_ADDR_W-1:0] offset);
    case (offset)
      REG_ID: return ID_VALUE;
      REG_VERSION: return VERSION_VALUE;
      REG_CTRL: return AXIL_DATA_W'(enable);
      REG_STATUS: return AXIL_DATA_W'({fatal, idle});
      REG_CMD_BASE_LO: return cmd_base[31:0];
      REG_CMD_BASE_HI: return AXIL_DATA_W'(cmd_base[AXI_ADDR_W-1:32]);
      REG_CMD_SIZE: return AXIL_DATA_W'(cmd_size);
      REG_CMD_TAIL: return AXIL_DATA_W'(cmd_tail);
      REG_CMD_HEAD: return AXIL_DATA_W'(cmd_head);
      REG_CPL_BASE_LO: return cpl_base[31:0];
      REG_CPL_BASE_HI: return AXIL_DATA_W'(cpl_base[AXI_ADDR_W-1:32]);
      REG_CPL_SIZE: return AXIL_DATA_W'(cpl_size);
      REG_CPL_TAIL: return AXIL_DATA_W'(cpl_tail);
      REG_CPL_HEAD: return AXIL_DATA_W'(cpl_head);
      REG_IRQ_STATUS: return AXIL_DATA_W'(irq_status);
      REG_IRQ_ENABLE: return AXIL_DATA_W'(irq_enable);
      REG_FATAL_INFO: return AXIL_DATA_W'(fatal_cause);
      default: return '0;
    endcase
  endfunction

  function automatic logic is_mapped(input logic [AXIL_ADDR_W-1:0] offset);
    case (offset)
      REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_CMD_BASE_LO, REG_CMD_BASE_HI, REG_CMD_SIZE,
          REG_CMD_TAIL, REG_CMD_HEAD, REG_CPL_BASE_LO, REG_CPL_BASE_HI, REG_CPL_SIZE,
          REG_CPL_TAIL, REG_CPL_HEAD, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_FATAL_INFO:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign old_value = register_value(s_axil_awaddr);
  assign new_value = (old_value & ~strobe_mask) | (s_axil_wdata & strobe_mask);
  assign write_mapped = is_mapped(s_axil_awaddr);

  // Ring sizes are powers of two from 2 to 65536 entries
  assign size_legal = (new_value >= 32'd2) && (new_value <= 32'd65536) &&
      ((new_value & (new_value - 32'd1)) == '0);

  // Ring placement changes only while the block is disabled and idle
  assign config_open = !enable && idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      cmd_base <= '0;
      cmd_size <= '0;
      cmd_tail <= '0;
      cpl_base <= '0;
      cpl_size <= '0;
      cpl_head <= '0;
      irq_enable <= '0;
      cmd_ring_reset <= 1'b0;
      cpl_ring_reset <= 1'b0;
    end else begin
      cmd_ring_reset <= 1'b0;
      cpl_ring_reset <= 1'b0;
      if (write_take) begin
        case (s_axil_awaddr)
          REG_CTRL: enable <= new_value[0];
          REG_CMD_BASE_LO: if (config_open) cmd_base[31:6] <= new_value[31:6];
          REG_CMD_BASE_HI: if (config_open) cmd_base[AXI_ADDR_W-1:32] <= new_value[AXI_ADDR_W-33:0];
          REG_CMD_SIZE: begin
            if (config_open && size_legal) begin
              cmd_size <= RING_SIZE_W'(new_value);
              cmd_tail <= '0;
              cmd_ring_reset <= 1'b1;
            end
          end
          REG_CMD_TAIL: if (new_value < AXIL_DATA_W'(cmd_size)) cmd_tail <= RING_IDX_W'(new_value);
          REG_CPL_BASE_LO: if (config_open) cpl_base[31:6] <= new_value[31:6];
          REG_CPL_BASE_HI: if (config_open) cpl_base[AXI_ADDR_W-1:32] <= new_value[AXI_ADDR_W-33:0];
          REG_CPL_SIZE: begin
            if (config_open && size_legal) begin
              cpl_size <= RING_SIZE_W'(new_value);
              cpl_head <= '0;
              cpl_ring_reset <= 1'b1;
            end
          end
          REG_CPL_HEAD: if (new_value < AXIL_DATA_W'(cpl_size)) cpl_head <= RING_IDX_W'(new_value);
          REG_IRQ_ENABLE: irq_enable <= new_value[IRQ_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Answer writes, SLVERR for unmapped offsets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= AXI_RESP_OKAY;
    end else begin
      if (write_take) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= write_mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // Answer reads
  logic read_take;

  assign read_take = active && s_axil_arvalid && !s_axil_rvalid;
  assign s_axil_arready = read_take;
  assign read_value = register_value(s_axil_araddr);
  assign read_mapped = is_mapped(s_axil_araddr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= AXI_RESP_OKAY;
    end else begin
      if (read_take) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= read_value;
        s_axil_rresp  <= read_mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Fatal status keeps the first cause until reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fatal <= 1'b0;
      fatal_cause <= FATAL_NONE;
    end else if (fatal_event && !fatal) begin
      fatal <= 1'b1;
      fatal_cause <= fatal_cause_in;
    end
  end

  // Clear interrupt status by writing ones. A new event wins over the clear.
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CPL_BIT] = cpl_event;
    irq_set[IRQ_FATAL_BIT] = fatal_event && !fatal;
    irq_set[IRQ_IDLE_BIT] = idle && !idle_seen;
    irq_clear = (write_take && s_axil_awaddr == REG_IRQ_STATUS) ?
        (s_axil_wdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      idle_seen <= 1'b0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      idle_seen <= idle;
      irq <= |(((irq_status & ~irq_clear) | irq_set) & irq_enable);
    end
  end

endmodule
