// RBSP bit reader
module ntv_nal_bitrd
  import ntv_pkg::*;
  import ntv_nal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Items from the scanner
    input logic item_valid,
    output logic item_ready,
    input rbsp_item_t item,
    output logic skip_req,
    output logic [1:0] skip_seq,

    // Job items between NAL units
    output logic job_valid,
    output rbsp_item_t job_item,
    input logic job_ready,

    // NAL state
    output logic nal_active,
    input  logic nal_next,

    // Field reads
    input rd_op_e rd_op,
    input logic [5:0] rd_bits,
    output logic rd_ok,
    output logic rd_err,
    output logic [31:0] rd_value,
    output logic more_known,
    output logic more_data,

    // Slice data
    input logic data_mode,
    output logic data_done,
    ntv_bits_if.source bits
);

  localparam int unsigned WIN_W = 128;
  localparam int unsigned AVAIL_W = 8;
  localparam int unsigned ITEM_W = ITEM_BYTES * 8;
  localparam int unsigned HELD_W = 36;

  logic [WIN_W-1:0] win;
  logic [AVAIL_W-1:0] avail;
  logic tail;
  logic started;
  logic dropping;
  logic [1:0] seq;
  logic [2:0] phase;
  logic first_word;

  // Zero bits of the slice data behind the window, not yet known to be data
  logic [HELD_W-1:0] held_zeros;

  // Item handling
  logic absorb;
  logic park;
  logic data_item;
  logic zero_item;
  logic ones_after;
  logic [ITEM_W-1:0] item_bits;

  always_comb begin
    for (int k = 0; k < ITEM_BYTES; k++) begin
      item_bits[ITEM_W-1-8*k-:8] = item.bytes[k];
    end
  end

  // Zero items of the slice data are counted instead of stored once zeros are held or the window
  // is full, so cabac_zero_word padding of any length never reaches the macroblock decoder
  assign data_item = item_valid && (item.kind == ITEM_DATA);
  assign zero_item = data_item && (item_bits == '0);
  assign park = data_mode && nal_active && !tail && !nal_next && zero_item &&
      ((held_zeros != '0) || (avail > AVAIL_W'(WIN_W - ITEM_W)));
  assign ones_after = data_mode && data_item && !zero_item;

  assign job_valid = item_valid && (item.kind != ITEM_DATA) && !started && !dropping;
  assign job_item = item;
  assign absorb = data_item && !tail && (avail <= AVAIL_W'(WIN_W - ITEM_W)) && !nal_next && !park &&
      (held_zeros == '0);
  assign item_ready = (job_valid && job_ready) || absorb || park ||
      (dropping && item_valid && (item.kind == ITEM_DATA));
  assign nal_active = started && !dropping;
  assign skip_req = nal_next && !tail;
  assign skip_seq = seq;

  // Exp-Golomb decode
  logic [5:0] lead;
  logic lead_ok;
  logic [32:0] code;
  logic [6:0] ue_len;

  always_comb begin
    lead = 6'd32;
    for (int k = 0; k < 32; k++) begin
      if (win[WIN_W-32+k]) begin
        lead = 6'(31 - k);
      end
    end
    lead_ok = (lead != 6'd32);
    ue_len = {lead, 1'b1};
    code = 33'(win[WIN_W-1-:64] >> (7'd63 - {lead, 1'b0})) - 33'd1;
  end

  // Field value and length
  logic [6:0] need;
  logic [31:0] value;
  logic bad_code;
  logic [2:0] align_bits;

  always_comb begin
    need = '0;
    value = '0;
    bad_code = 1'b0;
    align_bits = 3'd0 - phase;
    case (rd_op)
      RD_U: begin
        need  = 7'(rd_bits);
        value = win[WIN_W-1-:32] >> (6'd32 - rd_bits);
      end
      RD_UE: begin
        need = ue_len;
        bad_code = !lead_ok;
        value = code[31:0];
      end
      RD_SE: begin
        need = ue_len;
        bad_code = !lead_ok;
        if (code[0]) begin
          value = 32'((code + 33'd1) >> 1);
        end else begin
          value = 32'(-(code >> 1));
        end
      end
      RD_ALIGN: begin
        need = 7'(align_bits);
        // Alignment bits read as one flag: set when they are all ones
        value = 32'((win[WIN_W-1-:8] >> (4'd8 - 4'(align_bits))) == (8'hFF >> (4'd8 - 4'(align_bits))));
      end
      default: begin
      end
    endcase
  end

  // An Exp-Golomb code without a set bit in its first 32 bits is bad only once those bits are
  // known. Until then the read waits, because the next item of the NAL may not have arrived yet.
  logic code_known;

  assign code_known = tail || (avail >= AVAIL_W'(32));
  assign rd_value = value;
  assign rd_ok = (rd_op != RD_NONE) && nal_active && !bad_code && (AVAIL_W'(need) <= avail);
  assign rd_err = (rd_op != RD_NONE) && nal_active &&
      ((bad_code && code_known) || (tail && (AVAIL_W'(need) > avail)));

  // more_rbsp_data: bits beyond avail are always zero
  assign more_data = (win[WIN_W-2:0] != '0);
  assign more_known = tail || more_data || (avail >= AVAIL_W'(96));

  // Slice data words with the stop bit removed
  logic [6:0] last_one;
  logic stop_found;
  logic [7:0] before_stop;

  always_comb begin
    stop_found = 1'b0;
    last_one   = '0;
    for (int k = WIN_W - 1; k >= 0; k--) begin
      if (win[k]) begin
        stop_found = 1'b1;
        last_one   = 7'(k);
      end
    end
    before_stop = 8'(WIN_W - 1) - 8'(last_one);
  end

  logic [5:0] word_count;
  logic word_last;

  always_comb begin
    bits.valid = 1'b0;
    word_count = 6'd32;
    word_last  = 1'b0;
    if (data_mode && nal_active) begin
      if (tail) begin
        bits.valid = 1'b1;
        if (stop_found) begin
          if (before_stop <= 8'd32) begin
            word_last  = 1'b1;
            word_count = (before_stop == '0) ? 6'd1 : 6'(before_stop);
          end
        end else if (avail <= AVAIL_W'(32)) begin
          word_last  = 1'b1;
          word_count = (avail == '0) ? 6'd1 : 6'(avail);
        end
      end else begin
        // A set bit after the word, in the window or in the next item, shows it is all data
        bits.valid = (win[WIN_W-34:0] != '0) || (ones_after && (avail >= AVAIL_W'(32)));
      end
    end
  end

  assign bits.data  = (word_last && (before_stop == '0)) ? '0 : win[WIN_W-1-:32];
  assign bits.count = word_count;
  assign bits.last  = word_last;
  assign bits.first = first_word;
  assign bits.phase = phase;
  assign data_done  = bits.valid && bits.ready && word_last;

  // Bits taken this cycle
  logic [6:0] take;
  logic [AVAIL_W-1:0] left;
  logic [AVAIL_W-1:0] release_bits;

  always_comb begin
    take = '0;
    if (rd_ok) begin
      take = need;
    end else if (bits.valid && bits.ready) begin
      take = (AVAIL_W'(word_count) > avail) ? 7'(avail) : 7'(word_count);
    end
    left = avail - AVAIL_W'(take);

    // Held zeros are data once a set bit follows; bits past avail are zero, so they only extend it
    release_bits = '0;
    if (ones_after && (held_zeros != '0)) begin
      if (HELD_W'(AVAIL_W'(WIN_W) - left) < held_zeros) begin
        release_bits = AVAIL_W'(WIN_W) - left;
      end else begin
        release_bits = AVAIL_W'(held_zeros);
      end
    end
  end

  // Window update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win <= '0;
      avail <= '0;
      tail <= 1'b0;
      started <= 1'b0;
      dropping <= 1'b0;
      seq <= '0;
      phase <= '0;
      first_word <= 1'b1;
      held_zeros <= '0;
    end else begin
      if (nal_next) begin
        held_zeros <= '0;
        win <= '0;
        avail <= '0;
        tail <= 1'b0;
        started <= 1'b0;
        phase <= '0;
        first_word <= 1'b1;
        dropping <= !tail;
        if (tail) begin
          seq <= seq + 2'd1;
        end
      end else if (dropping) begin
        if (item_valid && (item.kind == ITEM_DATA) && item.nal_end) begin
          dropping <= 1'b0;
          seq <= seq + 2'd1;
        end
      end else begin
        if (absorb) begin
          win <= (win << take) | ({item_bits, {(WIN_W - ITEM_W) {1'b0}}} >> left);
          avail <= left + AVAIL_W'({item.count, 3'b000});
          started <= 1'b1;
          tail <= item.nal_end;
        end else begin
          win   <= win << take;
          avail <= left + release_bits;
        end
        if (park) begin
          // Zeros up to the end of the NAL unit are padding and are dropped
          held_zeros <= item.nal_end ? '0 : held_zeros + HELD_W'({item.count, 3'b000});
          tail <= item.nal_end;
        end else begin
          held_zeros <= held_zeros - HELD_W'(release_bits);
        end
        phase <= phase + 3'(take);
        if (bits.valid && bits.ready) begin
          first_word <= 1'b0;
        end
      end
    end
  end

endmodule
