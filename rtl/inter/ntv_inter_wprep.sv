// Weight tables and window weights
module ntv_inter_wprep
  import ntv_pkg::*;
  import ntv_inter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input pic_rec_t pic,
    ntv_recbc_if.sink recbc,

    // First beat of a window
    input logic req_valid,
    input logic [SLICE_SLOT_W-1:0] req_slot,
    input logic req_conceal,
    input logic req_field,  // field macroblock of an MBAFF frame
    input logic req_bottom,  // its parity
    input logic req_chroma,
    input logic req_list,
    input logic [1:0] req_pred_flags,
    input logic [1:0][REF_IDX_W-1:0] req_ref_idx,
    input logic [PARAM_INDEX_W-1:0] req_index,

    // Weights of the window in the third cycle after the request
    output logic out_valid,
    output logic [PARAM_INDEX_W-1:0] out_index,
    output window_weight_t out_weight
);

  localparam int unsigned TABLE_DEPTH = SLICE_SLOTS * 2 * 8;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned PRODUCT_W = 24;
  localparam int unsigned SCALE_W = 11;
  localparam tx_table_t TX_TABLE = make_tx_table();

  typedef table_entry_t [ENTRIES_PER_WORD-1:0] table_word_t;

  // An entry is kept as a 48-bit body and 2 side bits, so that a table word fits three 64-bit
  // regfile columns. Weights in the body keep 8 bits, because the flags stand for the default
  // weight 1 << denominator, the one value outside -128 to 127.
  localparam int unsigned BODY_W = 3 * DPOC_W;
  localparam int unsigned SIDE_W = 2;

  typedef logic [ENTRIES_PER_WORD-1:0][BODY_W-1:0] body_word_t;
  typedef logic [ENTRIES_PER_WORD-1:0][SIDE_W-1:0] side_word_t;

  // ------------------------------------------------------------------
  // Slice parameters by slice slot
  // ------------------------------------------------------------------
  wp_mode_e [SLICE_SLOTS-1:0] mode;
  logic [SLICE_SLOTS-1:0][2:0] luma_denom;
  logic [SLICE_SLOTS-1:0][2:0] chroma_denom;
  slice_rec_t slice_word;
  logic slice_valid;

  assign slice_word  = slice_rec_t'(recbc.data);
  assign slice_valid = recbc.valid && (recbc.kind == BC_SLICE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLICE_SLOTS; s++) begin
        mode[s] <= WP_DEFAULT;
      end
      luma_denom   <= '0;
      chroma_denom <= '0;
    end else if (slice_valid && recbc.index == '0) begin
      if (slice_word.slice_type == SLICE_P && slice_word.weighted_pred) begin
        mode[recbc.slice_slot] <= WP_EXPLICIT;
      end else if (slice_word.slice_type == SLICE_B && slice_word.weighted_bipred_idc == 2'd1) begin
        mode[recbc.slice_slot] <= WP_EXPLICIT;
      end else if (slice_word.slice_type == SLICE_B && slice_word.weighted_bipred_idc == 2'd2) begin
        mode[recbc.slice_slot] <= WP_IMPLICIT;
      end else begin
        mode[recbc.slice_slot] <= WP_DEFAULT;
      end
      luma_denom[recbc.slice_slot]   <= slice_word.luma_log2_denom;
      chroma_denom[recbc.slice_slot] <= slice_word.chroma_log2_denom;
    end
  end

  // ------------------------------------------------------------------
  // Fill table words with the weight entries of explicit slices or the picture order of implicit ones
  // ------------------------------------------------------------------
  poc_t current_poc;
  logic list_word;
  logic weight_word;
  logic [5:0] list_index;
  logic [5:0] weight_index;
  ref_entry_t [1:0] ref_pair;
  order_entry_t [1:0] order_pair;
  order_entry_t [1:0] order_held;
  weight_entry_t [ENTRIES_PER_WORD-1:0] weight_quad;
  body_word_t write_body;
  side_word_t write_side;
  logic write_en;
  logic [TABLE_ADDR_W-1:0] write_addr;

  // Picture order of a frame is the smaller of its field orders
  function automatic poc_t order_of(input parity_e parity, input poc_t top, input poc_t bottom);
    if (parity == FIELD_TOP) begin
      return top;
    end else if (parity == FIELD_BOTTOM) begin
      return bottom;
    end
    return (top < bottom) ? top : bottom;
  endfunction

  // Saturate the distance, which a conforming stream never needs
  function automatic logic signed [DPOC_W-1:0] saturate(input logic signed [32:0] value);
    if (value > 33'sd32767) begin
      return 16'sh7fff;
    end else if (value < -33'sd32768) begin
      return 16'sh8000;
    end
    return value[DPOC_W-1:0];
  endfunction

  assign current_poc = order_of(pic.structure, pic.poc_top, pic.poc_bottom);
  assign list_index = recbc.index - 6'(SLICE_LIST0_WORD);
  assign weight_index = recbc.index - 6'(SLICE_WEIGHT0_WORD);
  assign list_word = slice_valid && (recbc.index >= 6'(SLICE_LIST0_WORD))
      && (recbc.index < 6'(SLICE_WEIGHT0_WORD)) && (mode[recbc.slice_slot] == WP_IMPLICIT);
  assign weight_word = slice_valid && (recbc.index >= 6'(SLICE_WEIGHT0_WORD))
      && (recbc.index < 6'(SLICE_REC_WORDS)) && (mode[recbc.slice_slot] == WP_EXPLICIT);
  assign ref_pair = recbc.data;
  assign weight_quad = recbc.data;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      order_pair[e] = '0;
      order_pair[e].long_term = ref_pair[e].long_term;
      order_pair[e].distance = saturate(
        33'(current_poc) - 33'(order_of(
          ref_pair[e].parity, ref_pair[e].poc_top, ref_pair[e].poc_bottom))
      );
      order_pair[e].top_distance = saturate(33'(current_poc) - 33'(ref_pair[e].poc_top));
      order_pair[e].bottom_distance = saturate(33'(current_poc) - 33'(ref_pair[e].poc_bottom));
    end
  end

  // Two list words fill one table word, so the even one waits
  always_ff @(posedge clk) begin
    if (list_word && !list_index[0]) begin
      order_held <= order_pair;
    end
  end

  // Pack order entries as the three distances with the long-term bit on the side, and weight
  // entries as 8-bit weights and offsets with the two flags on the side
  order_entry_t [ENTRIES_PER_WORD-1:0] order_quad;

  assign order_quad = {order_pair[1], order_pair[0], order_held[1], order_held[0]};

  always_comb begin
    write_en   = 1'b0;
    write_addr = '0;
    write_body = '0;
    write_side = '0;
    if (list_word && list_index[0]) begin
      write_en   = 1'b1;
      write_addr = {recbc.slice_slot, list_index[4], list_index[3:1]};
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        write_side[e] = {1'b0, order_quad[e].long_term};
        write_body[e] = {
          order_quad[e].bottom_distance, order_quad[e].top_distance, order_quad[e].distance
        };
      end
    end else if (weight_word) begin
      write_en   = 1'b1;
      write_addr = {recbc.slice_slot, weight_index[3:0]};
      for (int e = 0; e < ENTRIES_PER_WORD; e++) begin
        write_side[e] = {weight_quad[e].chroma_flag, weight_quad[e].luma_flag};
        write_body[e] = {
          weight_quad[e].cr_offset,
          weight_quad[e].cr_weight[7:0],
          weight_quad[e].cb_offset,
          weight_quad[e].cb_weight[7:0],
          weight_quad[e].luma_offset,
          weight_quad[e].luma_weight[7:0]
        };
      end
    end
  end

  // Name the entry of a field macroblock's index, which is refIdx >> 1 (8.4.2.3)
  logic [REF_IDX_W-1:0] req_entry;
  logic req_ref_bottom;

  assign req_entry = req_field ? (req_ref_idx[req_list] >> 1) : req_ref_idx[req_list];
  assign req_ref_bottom = req_bottom ^ req_ref_idx[req_list][0];

  body_word_t read_body;
  side_word_t read_side;

  ntv_ram_1r1w #(
      .WIDTH($bits(body_word_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk(clk),
      .wr_en(write_en),
      .wr_addr(write_addr),
      .wr_data(write_body),
      .rd_en(req_valid),
      .rd_addr({req_slot, req_list, req_entry[4:2]}),
      .rd_data(read_body)
  );

  ntv_ram_1r1w #(
      .WIDTH($bits(side_word_t)),
      .DEPTH(TABLE_DEPTH)
  ) u_table_side (
      .clk(clk),
      .wr_en(write_en),
      .wr_addr(write_addr),
      .wr_data(write_side),
      .rd_en(req_valid),
      .rd_addr({req_slot, req_list, req_entry[4:2]}),
      .rd_data(read_side)
  );

  // ------------------------------------------------------------------
  // Stage 1 selects the entry of the window's list and keeps list 0's entry for list 1
  // ------------------------------------------------------------------
  logic s1_valid;
  logic [PARAM_INDEX_W-1:0] s1_index;
  wp_mode_e s1_mode;
  logic [2:0] s1_denom;
  logic s1_chroma;
  logic s1_list;
  logic s1_bi;
  logic [1:0] s1_select;
  logic s1_field;
  logic s1_bottom;
  logic s1_ref_bottom;
  logic s1_explicit;
  table_entry_t s1_entry;
  table_entry_t list0_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      s1_index <= req_index;
      s1_mode <= req_conceal ? WP_DEFAULT : mode[req_slot];
      s1_explicit <= mode[req_slot] == WP_EXPLICIT;
      s1_denom <= req_chroma ? chroma_denom[req_slot] : luma_denom[req_slot];
      s1_chroma <= req_chroma;
      s1_list <= req_list;
      s1_bi <= (req_pred_flags == 2'b11);
      s1_select <= req_entry[1:0];
      s1_field <= req_field;
      s1_bottom <= req_bottom;
      s1_ref_bottom <= req_ref_bottom;
    end
  end

  // Unpack the selected entry as the slot's mode wrote it
  function automatic table_entry_t unpack(input logic [BODY_W-1:0] body,
                                          input logic [SIDE_W-1:0] side, input logic explicit);
    table_entry_t weight_entry;
    order_entry_t order_entry;
    weight_entry.chroma_flag = side[1];
    weight_entry.luma_flag = side[0];
    weight_entry.cr_offset = body[47:40];
    weight_entry.cr_weight = weight_t'($signed(body[39:32]));
    weight_entry.cb_offset = body[31:24];
    weight_entry.cb_weight = weight_t'($signed(body[23:16]));
    weight_entry.luma_offset = body[15:8];
    weight_entry.luma_weight = weight_t'($signed(body[7:0]));
    order_entry = '0;
    order_entry.long_term = side[0];
    order_entry.bottom_distance = body[3*DPOC_W-1:2*DPOC_W];
    order_entry.top_distance = body[2*DPOC_W-1:DPOC_W];
    order_entry.distance = body[DPOC_W-1:0];
    return explicit ? weight_entry : table_entry_t'(order_entry);
  endfunction

  assign s1_entry = unpack(read_body[s1_select], read_side[s1_select], s1_explicit);

  // Pick the distance of the field a field macroblock reads
  order_entry_t s1_order;
  logic signed [DPOC_W-1:0] s1_distance;

  assign s1_order = order_entry_t'(s1_entry);

  always_comb begin
    if (!s1_field) begin
      s1_distance = s1_order.distance;
    end else if (s1_ref_bottom) begin
      s1_distance = s1_order.bottom_distance;
    end else begin
      s1_distance = s1_order.top_distance;
    end
  end

  // Move tb from the frame's POC to the field of the macroblock's parity, which td does not need
  // because the offset cancels
  logic signed [DPOC_W-1:0] top_offset;
  logic signed [DPOC_W-1:0] bottom_offset;
  logic signed [  DPOC_W:0] list0_distance;
  logic signed [DPOC_W+1:0] list0_tb_distance;

  assign top_offset = saturate(33'(pic.poc_top) - 33'(current_poc));
  assign bottom_offset = saturate(33'(pic.poc_bottom) - 33'(current_poc));

  always_ff @(posedge clk) begin
    if (s1_valid && !s1_list) begin
      list0_entry <= s1_entry;
      list0_distance <= (DPOC_W + 1)'(s1_distance);
      if (!s1_field) begin
        list0_tb_distance <= (DPOC_W + 2)'(s1_distance);
      end else begin
        list0_tb_distance <= (DPOC_W + 2)'(s1_distance)
            + (DPOC_W + 2)'(s1_bottom ? bottom_offset : top_offset);
      end
    end
  end

  // Weight and offset of one list
  typedef struct packed {
    weight_t weight;
    weight_t offset;
  } list_weight_t;

  // Explicit weight and offset of one plane, or the defaults when the entry has none
  function automatic list_weight_t explicit_plane(input table_entry_t entry, input logic chroma,
                                                  input logic component, input logic [2:0] denom);
    list_weight_t result;
    if (!chroma && entry.luma_flag) begin
      result.weight = entry.luma_weight;
      result.offset = weight_t'(entry.luma_offset);
    end else if (chroma && entry.chroma_flag) begin
      result.weight = component ? entry.cr_weight : entry.cb_weight;
      result.offset = component ? weight_t'(entry.cr_offset) : weight_t'(entry.cb_offset);
    end else begin
      result.weight = weight_t'(9'd1 << denom);
      result.offset = '0;
    end
    return result;
  endfunction

  // Derive explicit weights at once, and tb and tx of implicit ones
  order_entry_t order0;
  order_entry_t order1;
  logic signed [DPOC_W:0] td_full;
  logic signed [7:0] td;
  logic signed [7:0] tb;
  logic [7:0] td_magnitude;
  logic signed [TX_W:0] tx;
  window_weight_t explicit_weight;

  function automatic logic signed [7:0] clip_order(input logic signed [DPOC_W+1:0] value);
    if (value > 18'sd127) begin
      return 8'sd127;
    end else if (value < -18'sd128) begin
      return -8'sd128;
    end
    return value[7:0];
  endfunction

  assign order0 = order_entry_t'(list0_entry);
  assign order1 = order_entry_t'(s1_entry);
  assign td_full = list0_distance - (DPOC_W + 1)'(s1_distance);
  assign td = clip_order((DPOC_W + 2)'(td_full));
  assign tb = clip_order(list0_tb_distance);
  assign td_magnitude = td[7] ? 8'(-td) : 8'(td);

  always_comb begin
    tx = '0;
    if (td_magnitude != '0) begin
      tx = (TX_W + 1)'(TX_TABLE[7'(td_magnitude-1'b1)]);
      if (td[7]) begin
        tx = -tx;
      end
    end
  end

  // Offset of a bi-predicted pair, (o0 + o1 + 1) >> 1
  function automatic weight_t pair_offset(input weight_t offset0, input weight_t offset1);
    logic signed [WEIGHT_W:0] sum;
    sum = (WEIGHT_W + 1)'(1) + $signed({offset0[WEIGHT_W-1], offset0}) +
        $signed({offset1[WEIGHT_W-1], offset1});
    return weight_t'(sum >>> 1);
  endfunction

  always_comb begin
    list_weight_t own0;
    list_weight_t own1;
    list_weight_t other0;
    list_weight_t other1;
    own0   = explicit_plane(s1_entry, s1_chroma, 1'b0, s1_denom);
    own1   = explicit_plane(s1_entry, s1_chroma, 1'b1, s1_denom);
    other0 = explicit_plane(list0_entry, s1_chroma, 1'b0, s1_denom);
    other1 = explicit_plane(list0_entry, s1_chroma, 1'b1, s1_denom);
    if (s1_list && s1_bi) begin
      explicit_weight.shift = SHIFT_W'(s1_denom) + 1'b1;
      explicit_weight.plane[0] = '{
          own: own0.weight,
          other: other0.weight,
          offset: pair_offset(own0.offset, other0.offset)
      };
      explicit_weight.plane[1] = '{
          own: own1.weight,
          other: other1.weight,
          offset: pair_offset(own1.offset, other1.offset)
      };
    end else begin
      explicit_weight.shift = SHIFT_W'(s1_denom);
      explicit_weight.plane[0] = '{own: own0.weight, other: '0, offset: own0.offset};
      explicit_weight.plane[1] = '{own: own1.weight, other: '0, offset: own1.offset};
    end
  end

  // ------------------------------------------------------------------
  // Stages 2 and 3 form DistScaleFactor from one multiply, then the weights
  // ------------------------------------------------------------------
  logic s2_valid;
  logic [PARAM_INDEX_W-1:0] s2_index;
  wp_mode_e s2_mode;
  logic s2_pair;
  logic s2_fallback;
  logic signed [7:0] s2_tb;
  logic signed [TX_W:0] s2_tx;
  window_weight_t s2_explicit;
  logic s3_valid;
  logic [PARAM_INDEX_W-1:0] s3_index;
  wp_mode_e s3_mode;
  logic s3_pair;
  logic s3_fallback;
  logic signed [PRODUCT_W-1:0] s3_product;
  window_weight_t s3_explicit;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_index <= s1_index;
    s2_mode <= s1_mode;
    s2_pair <= s1_list && s1_bi;
    s2_fallback <= order0.long_term || order1.long_term || (td == '0);
    s2_tb <= tb;
    s2_tx <= tx;
    s2_explicit <= explicit_weight;
    s3_index <= s2_index;
    s3_mode <= s2_mode;
    s3_pair <= s2_pair;
    s3_fallback <= s2_fallback;
    s3_product <= PRODUCT_W'(s2_tb) * PRODUCT_W'(s2_tx);
    s3_explicit <= s2_explicit;
  end

  logic signed [PRODUCT_W-1:0] scaled;
  logic signed [SCALE_W-1:0] scale;
  logic signed [SCALE_W-3:0] implicit1;
  logic implicit_ok;
  window_weight_t weight;

  assign scaled = (s3_product + PRODUCT_W'(32)) >>> 6;
  assign scale = (scaled > 24'sd1023) ? 11'sd1023
      : ((scaled < -24'sd1024) ? -11'sd1024 : scaled[SCALE_W-1:0]);
  assign implicit1 = scale[SCALE_W-1:2];
  assign implicit_ok = !s3_fallback && (implicit1 >= -9'sd64) && (implicit1 <= 9'sd128);

  always_comb begin
    weight = '0;
    weight.plane[0].own = 9'sd1;
    weight.plane[1].own = 9'sd1;
    if (s3_mode == WP_EXPLICIT) begin
      weight = s3_explicit;
    end else if (s3_pair && s3_mode == WP_IMPLICIT) begin
      weight.shift = SHIFT_W'(6);
      for (int p = 0; p < 2; p++) begin
        weight.plane[p].own   = implicit_ok ? weight_t'(implicit1) : 9'sd32;
        weight.plane[p].other = implicit_ok ? 9'sd64 - weight_t'(implicit1) : 9'sd32;
      end
    end else if (s3_pair) begin
      weight.shift = SHIFT_W'(1);
      weight.plane[0].other = 9'sd1;
      weight.plane[1].other = 9'sd1;
    end
  end

  assign out_valid  = s3_valid;
  assign out_index  = s3_index;
  assign out_weight = weight;

  // The other record kinds and the bits above 53 of each weight entry are not needed here
  logic unused;
  assign unused = ^{
    recbc.last,
    list_index[5],
    weight_index[5:4],
    order0,
    order1,
    order_quad,
    s1_order,
    pic,
    weight_quad,
    ref_pair,
    slice_word,
    scale[1:0]
  };

endmodule
