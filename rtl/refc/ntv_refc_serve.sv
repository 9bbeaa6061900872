// Reference cache banks and window beats
module ntv_refc_serve
  import ntv_pkg::*;
  import ntv_refc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Windows with their lines, in window order
    input logic desc_valid,
    output logic desc_ready,
    input desc_t desc,
    input logic [BANKS-1:0][WAYS-1:0] line_ready,

    // Block fills
    input logic fill_valid,
    input logic [BANK_W-1:0] fill_bank,
    input logic [WAY_W-1:0] fill_way,
    input logic [2*AXI_DATA_W-1:0] fill_data,

    // Lines of a window that has been sent
    output logic release_valid,
    output entry_map_t release_map,

    ntv_refwin_if.source win
);

  localparam int unsigned LINE_BITS = 2 * AXI_DATA_W;
  localparam int unsigned BEAT_ROWS = 9;

  // Beat on its way through the bank read
  typedef struct packed {
    logic chroma;
    logic list;
    logic [3:0] block;
    logic [1:0] width4;
    logic [1:0] height4;
    logic [1:0] pred_flags;
    logic [1:0][REF_IDX_W-1:0] ref_idx;
    mv_t mv;
    logic [4:0] row;
    logic last;
    logic last_of_mb;
    entry_map_t entries;
  } beat_info_t;

  // Clamp one coordinate into 0 to max
  function automatic coord_t clamp(input scoord_t value, input coord_t max);
    if (value < 0) begin
      return '0;
    end else if (value > $signed({1'b0, max})) begin
      return max;
    end
    return COORD_W'(value);
  endfunction

  // ------------------------------------------------------------------
  // Banks: one line per bank per cycle, so a beat reads every line it needs at once
  // ------------------------------------------------------------------
  logic [BANKS-1:0] bank_rd;
  logic [BANKS-1:0][WAY_W-1:0] bank_rd_way;
  logic [BANKS-1:0][LINE_BITS-1:0] bank_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ntv_ram_1r1w #(
        .WIDTH(LINE_BITS),
        .DEPTH(WAYS)
    ) u_bank (
        .clk(clk),
        .wr_en(fill_valid && (fill_bank == BANK_W'(b))),
        .wr_addr(fill_way),
        .wr_data(fill_data),
        .rd_en(bank_rd[b]),
        .rd_addr(bank_rd_way[b]),
        .rd_data(bank_data[b])
    );
  end

  // ------------------------------------------------------------------
  // Prepare: map the head window's next beat to banks, lines and bytes
  // ------------------------------------------------------------------
  win_req_t head;
  logic [1:0] beat;
  logic [1:0] beats;
  logic prep_load;
  logic prep_valid;
  logic issue;
  logic pend_valid;
  logic pend_advance;
  logic out_valid;

  assign head = desc.req;
  assign beats = (head.lines > 5'd18) ? 2'd2 : ((head.lines > 5'd9) ? 2'd1 : 2'd0);

  // The head leaves the queue when its last beat is prepared
  assign prep_load = desc_valid && (!prep_valid || issue) && !clear;
  assign desc_ready = prep_load && (beat == beats);

  // Row and byte positions of the beat
  logic [BEAT_ROWS-1:0][2:0] row_slot;
  logic [BEAT_ROWS-1:0][1:0] row_line;
  logic [BEAT_ROWS-1:0][1:0] row_phase_of;
  logic [BEAT_ROWS-1:0] row_in;
  logic [WIN_BYTES-1:0][3:0] byte_offset;
  logic [WIN_BYTES-1:0][1:0] byte_phase;
  coord_t [WIN_BYTES-1:0] byte_x;
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0][WAY_W-1:0] bank_way;

  always_comb begin
    for (int r = 0; r < BEAT_ROWS; r++) begin
      coord_t y;
      coord_t row_index;
      logic   parity;
      y = clamp(head.origin_y + scoord_t'(BEAT_ROWS * beat + r), head.max_y);
      parity = y[0];
      row_in[r] = (5'(BEAT_ROWS * beat + r) < head.lines);
      if (head.frame_order) begin
        row_index   = y >> 2;
        row_slot[r] = 3'(row_index - head.row_first);
        row_line[r] = y[1:0];
      end else begin
        row_index   = y >> 3;
        row_slot[r] = {parity, 2'(row_index - head.field_first[parity])};
        row_line[r] = y[2:1];
      end
      row_phase_of[r] = row_phase(head.frame_order, row_index, parity);
    end
    for (int b = 0; b < WIN_BYTES; b++) begin
      if (head.chroma) begin
        byte_x[b] = clamp(head.origin_x + scoord_t'(b / 2), head.max_x);
        byte_phase[b] = byte_x[b][4:3];
        byte_offset[b] = {byte_x[b][2:0], 1'(b % 2)};
      end else begin
        byte_x[b] = clamp(head.origin_x + scoord_t'(b), head.max_x);
        byte_phase[b] = byte_x[b][5:4];
        byte_offset[b] = byte_x[b][3:0];
      end
    end
  end

  // Bank reads of the beat
  always_comb begin
    bank_en  = '0;
    bank_way = '0;
    for (int r = 0; r < BEAT_ROWS; r++) begin
      for (int j = 0; j < COL_SLOTS; j++) begin
        if (row_in[r] && desc.entries[row_slot[r]][j].used) begin
          bank_en[desc.entries[row_slot[r]][j].bank]  = 1'b1;
          bank_way[desc.entries[row_slot[r]][j].bank] = desc.entries[row_slot[r]][j].way;
        end
      end
    end
  end

  beat_info_t prep_info;
  logic [BEAT_ROWS-1:0][1:0] prep_row_line;
  logic [BEAT_ROWS-1:0][1:0] prep_row_phase;
  logic [WIN_BYTES-1:0][3:0] prep_byte_offset;
  logic [WIN_BYTES-1:0][1:0] prep_byte_phase;
  logic [BANKS-1:0] prep_bank_en;
  logic [BANKS-1:0][WAY_W-1:0] prep_bank_way;

  always_ff @(posedge clk) begin
    if (prep_load) begin
      prep_info <= '{
          chroma: head.chroma,
          list: head.list,
          block: head.block,
          width4: head.width4,
          height4: head.height4,
          pred_flags: head.pred_flags,
          ref_idx: head.ref_idx,
          mv: head.mv,
          row: 5'(BEAT_ROWS * beat),
          last: (beat == beats),
          last_of_mb: head.last_of_mb && (beat == beats),
          entries: desc.entries
      };
      prep_row_line <= row_line;
      prep_row_phase <= row_phase_of;
      prep_byte_offset <= byte_offset;
      prep_byte_phase <= byte_phase;
      prep_bank_en <= bank_en;
      prep_bank_way <= bank_way;
    end
  end

  // ------------------------------------------------------------------
  // Issue: read the banks once every line of the window has its data
  // ------------------------------------------------------------------
  logic lines_ok;

  always_comb begin
    lines_ok = 1'b1;
    for (int i = 0; i < ROW_SLOTS; i++) begin
      for (int j = 0; j < COL_SLOTS; j++) begin
        if (prep_info.entries[i][j].used
            && !line_ready[prep_info.entries[i][j].bank][prep_info.entries[i][j].way]) begin
          lines_ok = 1'b0;
        end
      end
    end
  end

  assign pend_advance = !out_valid || win.ready;
  assign issue = prep_valid && lines_ok && (!pend_valid || pend_advance) && !clear;
  assign bank_rd = issue ? prep_bank_en : '0;
  assign bank_rd_way = prep_bank_way;

  // ------------------------------------------------------------------
  // Pending beat: bank data arrives, then the beat is assembled
  // ------------------------------------------------------------------
  beat_info_t pend_info;
  logic [BEAT_ROWS-1:0][1:0] pend_row_line;
  logic [BEAT_ROWS-1:0][1:0] pend_row_phase;
  logic [WIN_BYTES-1:0][3:0] pend_byte_offset;
  logic [WIN_BYTES-1:0][1:0] pend_byte_phase;
  beat_info_t out_info;
  logic [BEAT_ROWS-1:0][WIN_BYTES-1:0][7:0] out_samples;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      beat <= '0;
      prep_valid <= 1'b0;
      pend_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (prep_load) begin
        beat <= (beat == beats) ? '0 : beat + 1'b1;
      end
      if (prep_load) begin
        prep_valid <= 1'b1;
      end else if (issue) begin
        prep_valid <= 1'b0;
      end
      if (pend_valid && pend_advance) begin
        out_valid <= 1'b1;
      end else if (win.ready) begin
        out_valid <= 1'b0;
      end
      if (issue) begin
        pend_valid <= 1'b1;
      end else if (pend_advance) begin
        pend_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pend_info <= prep_info;
      pend_row_line <= prep_row_line;
      pend_row_phase <= prep_row_phase;
      pend_byte_offset <= prep_byte_offset;
      pend_byte_phase <= prep_byte_phase;
    end
    if (pend_valid && pend_advance) begin
      out_info <= pend_info;
      for (int r = 0; r < BEAT_ROWS; r++) begin
        for (int b = 0; b < WIN_BYTES; b++) begin
          out_samples[r][b] <= bank_data[{
            pend_byte_phase[b], pend_row_phase[r]
          }][128*pend_row_line[r]+8*pend_byte_offset[b]+:8];
        end
      end
    end
  end

  assign win.valid = rst_n && out_valid;
  assign win.chroma = out_info.chroma;
  assign win.list = out_info.list;
  assign win.block = out_info.block;
  assign win.width4 = out_info.width4;
  assign win.height4 = out_info.height4;
  assign win.pred_flags = out_info.pred_flags;
  assign win.ref_idx = out_info.ref_idx;
  assign win.mv = out_info.mv;
  assign win.row = out_info.row;
  assign win.last = out_info.last;
  assign win.last_of_mb = out_info.last_of_mb;
  assign win.samples = out_samples;

  // Walk fields the serve stage does not need
  logic unused;
  assign unused = ^{head.slot, head.base, head.col_last, head.row_last, head.parity_used,
                    head.field_last, head.col_first, byte_x};

  // Lines are released in window order once the window's last beat is taken
  assign release_valid = win.valid && win.ready && out_info.last;
  assign release_map = out_info.entries;

endmodule
