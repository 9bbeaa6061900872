// Slice data bit window
module ntv_mbsyn_bitrd
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice data words
    input logic in_valid,
    output logic in_ready,
    input logic [31:0] in_data,
    input logic [5:0] in_count,
    input logic in_first,
    input logic [2:0] in_phase,
    input logic in_last,

    // Control from the macroblock layer
    input logic start,
    input logic flush,

    // Window, its top bit is the next bit
    output logic [WIN_BITS-1:0] window,
    output logic [WIN_COUNT_W-1:0] avail,
    output logic ended,
    output logic [2:0] byte_phase,
    input logic [USE_W-1:0] consume
);

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SYNC,
    RD_RUN,
    RD_FLUSH
  } rd_state_e;

  rd_state_e state;
  logic [WIN_COUNT_W-1:0] avail_after;
  logic [WIN_BITS-1:0] window_after;
  logic [31:0] data_mask;
  logic [31:0] data_clean;
  logic [WIN_BITS-1:0] data_placed;
  logic take;
  logic accept;

  // Accept a word only while there is room for all of it
  always_comb begin
    in_ready = 1'b0;
    case (state)
      RD_SYNC:  in_ready = 1'b1;
      RD_FLUSH: in_ready = !in_first;
      RD_RUN:   in_ready = !ended && (avail <= WIN_COUNT_W'(WIN_BITS - 32));
      default:  in_ready = 1'b0;
    endcase
  end

  assign accept = in_valid && in_ready;
  assign take = accept && ((state == RD_RUN) || ((state == RD_SYNC) && in_first));

  // Shift out consumed bits and place the new word behind the rest
  assign avail_after = avail - WIN_COUNT_W'(consume);
  assign window_after = window << consume;
  assign data_mask = ~(32'hFFFF_FFFF >> in_count);
  assign data_clean = (in_count == 6'd32) ? in_data : (in_data & data_mask);
  assign data_placed = {data_clean, (WIN_BITS - 32)'(0)} >> ((state == RD_SYNC) ? WIN_COUNT_W'(0) : avail_after);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RD_IDLE;
      window <= '0;
      avail <= '0;
      ended <= 1'b0;
      byte_phase <= '0;
    end else begin
      if (start) begin
        state  <= RD_SYNC;
        window <= '0;
        avail  <= '0;
        ended  <= 1'b0;
      end else begin
        case (state)
          RD_IDLE: begin
          end
          RD_SYNC: begin
            if (flush) begin
              state <= RD_FLUSH;
            end else if (take) begin
              state <= RD_RUN;
              window <= data_placed;
              avail <= WIN_COUNT_W'(in_count);
              ended <= in_last;
              byte_phase <= in_phase;
            end
          end
          RD_RUN: begin
            if (flush) begin
              state  <= ended ? RD_IDLE : RD_FLUSH;
              window <= '0;
              avail  <= '0;
            end else begin
              window <= take ? (window_after | data_placed) : window_after;
              avail <= take ? (avail_after + WIN_COUNT_W'(in_count)) : avail_after;
              byte_phase <= byte_phase + consume[2:0];
              if (take && in_last) begin
                ended <= 1'b1;
              end
            end
          end
          default: begin
            // Stop at the next slice's first word, which a context reset can bring early
            if ((accept && in_last) || (in_valid && in_first)) begin
              state <= RD_IDLE;
              ended <= 1'b1;
            end
          end
        endcase
      end
    end
  end

endmodule
