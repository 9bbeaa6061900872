// Slice data bit window
module ntv_mbsyn_bitrd
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
#(
    localparam int unsigned LEND_W = 32,
    localparam int unsigned LEND_USED_W = 5
) (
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
    input logic [USE_W-1:0] consume,

    // Words lent to the CABAC engine; lent bits stay in the window until the engine uses them
    output logic lend_valid,
    input logic lend_ready,
    output logic [LEND_W-1:0] lend_data,
    output logic [5:0] lend_count,
    output logic lend_end,
    input logic [LEND_USED_W-1:0] lend_used,
    input logic lend_release
);

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SYNC,
    RD_RUN,
    RD_FLUSH
  } rd_state_e;

  rd_state_e state;
  logic first_taken;
  logic [WIN_COUNT_W-1:0] lent;
  logic end_lent;
  logic [WIN_COUNT_W-1:0] avail_after;
  logic [WIN_BITS-1:0] window_after;
  logic [USE_W-1:0] used_total;
  logic [31:0] data_mask;
  logic [31:0] data_clean;
  logic [WIN_BITS-1:0] data_placed;
  logic take;
  logic accept;

  // Accept a word only while there is room for all of it. A flush takes every word of its slice,
  // the first one too when it has not arrived yet, and stops before the next slice's first word.
  always_comb begin
    in_ready = 1'b0;
    case (state)
      RD_SYNC:  in_ready = 1'b1;
      RD_FLUSH: in_ready = !in_first || !first_taken;
      RD_RUN:   in_ready = !ended && (avail <= WIN_COUNT_W'(WIN_BITS - 32));
      default:  in_ready = 1'b0;
    endcase
  end

  assign accept = in_valid && in_ready;
  assign take = accept && ((state == RD_RUN) || ((state == RD_SYNC) && in_first));

  // Shift out consumed bits and place the new word behind the rest
  assign used_total = consume + USE_W'(lend_used);
  assign avail_after = avail - WIN_COUNT_W'(used_total);
  assign window_after = window << used_total;
  assign data_mask = ~(32'hFFFF_FFFF >> in_count);
  assign data_clean = (in_count == 6'd32) ? in_data : (in_data & data_mask);
  assign data_placed = {data_clean, (WIN_BITS - 32)'(0)} >> ((state == RD_SYNC) ? WIN_COUNT_W'(0) : avail_after);

  // Offer the next word from the first bit not lent, once the engine shows room
  logic [WIN_COUNT_W-1:0] free;
  logic [WIN_BITS-1:0] lend_window;
  logic [5:0] lend_count_next;
  logic unused_lend_window;
  logic offer_done;
  logic offer_load;

  assign free = avail - lent;
  assign lend_window = window << lent;
  assign unused_lend_window = ^lend_window[WIN_BITS-LEND_W-1:0];
  assign lend_count_next = (free >= WIN_COUNT_W'(LEND_W)) ? 6'(LEND_W) : 6'(free);
  assign offer_done = !lend_valid || lend_ready;
  assign offer_load = (state == RD_RUN) && !start && !flush && !lend_release && lend_ready &&
      offer_done && !end_lent && ((free >= WIN_COUNT_W'(LEND_W)) || ended);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RD_IDLE;
      first_taken <= 1'b0;
      window <= '0;
      avail <= '0;
      ended <= 1'b0;
      byte_phase <= '0;
    end else begin
      if (start) begin
        state <= RD_SYNC;
        first_taken <= 1'b0;
        window <= '0;
        avail <= '0;
        ended <= 1'b0;
      end else begin
        case (state)
          RD_IDLE: begin
          end
          RD_SYNC: begin
            if (flush) begin
              state <= RD_FLUSH;
            end else if (take) begin
              state <= RD_RUN;
              first_taken <= 1'b1;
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
              byte_phase <= byte_phase + used_total[2:0];
              if (take && in_last) begin
                ended <= 1'b1;
              end
            end
          end
          default: begin
            if (accept && in_first) begin
              first_taken <= 1'b1;
            end
            if ((accept && in_last) || (in_valid && in_first && first_taken)) begin
              state <= RD_IDLE;
              ended <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Lent bits and the offered word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lent <= '0;
      end_lent <= 1'b0;
      lend_valid <= 1'b0;
      lend_data <= '0;
      lend_count <= '0;
      lend_end <= 1'b0;
    end else if (start || flush || lend_release || (state != RD_RUN)) begin
      lent <= '0;
      end_lent <= 1'b0;
      lend_valid <= 1'b0;
    end else begin
      lent <= lent - WIN_COUNT_W'(lend_used) + (offer_load ? WIN_COUNT_W'(lend_count_next) : '0);
      if (offer_load) begin
        lend_valid <= 1'b1;
        lend_data  <= lend_window[WIN_BITS-1-:LEND_W];
        lend_count <= lend_count_next;
        lend_end   <= ended && (free <= WIN_COUNT_W'(LEND_W));
        end_lent   <= ended && (free <= WIN_COUNT_W'(LEND_W));
      end else if (lend_ready) begin
        lend_valid <= 1'b0;
      end
    end
  end

endmodule
