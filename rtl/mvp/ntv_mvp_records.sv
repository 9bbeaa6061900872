// Motion vector prediction record capture
module ntv_mvp_records
  import ntv_pkg::*;
  import ntv_mvp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pulse,
    input logic pic_start,
    ntv_recbc_if.sink recbc,

    // Words of the macroblock in step 1
    output mv_t [1:0][15:0] mvd,
    output ref_entry_t conceal_ref,

    // Slice number and direct prediction facts of each slice slot
    output logic [SLICE_SLOTS-1:0][15:0] slot_id,
    output slice_param_t [SLICE_SLOTS-1:0] slice_param,

    // List entry facts by slice slot, list and index; a read is served only with ref_rd_ready,
    // which a read with ref_rd_first always has
    input logic ref_rd,
    input logic ref_rd_first,
    input logic [REF_TAB_ADDR_W-1:0] ref_rd_addr,
    output logic ref_rd_ready,
    output ref_fact_t [1:0] ref_rd_fact
);

  // MVDs and conceal references of the next two macroblocks
  mv_t [1:0][15:0] mvd_in;
  mv_t [1:0][15:0] mvd_s0;
  ref_entry_t conceal_in;
  ref_entry_t conceal_s0;
  logic [15:0] slice_count;
  logic mvd_word;
  logic mvd_list;
  logic mvd_half;
  conceal_rec_t conceal_word;

  assign mvd_word = recbc.valid && (recbc.kind == BC_MB_MVD) && (recbc.index >= 6'd1)
      && (recbc.index <= 6'd4);
  assign mvd_list = (recbc.index >= 6'd3);
  assign mvd_half = recbc.index[0] ? 1'b0 : 1'b1;
  assign conceal_word = conceal_rec_t'(recbc.data);

  always_ff @(posedge clk) begin
    if (mvd_word) begin
      for (int i = 0; i < 8; i++) begin
        mvd_in[mvd_list][8*mvd_half+i] <= mv_t'(recbc.data[32*i+:32]);
      end
    end
    if (recbc.valid && recbc.kind == BC_CONCEAL) begin
      conceal_in <= conceal_word.ref_pic;
    end
    if (pulse) begin
      mvd_s0 <= mvd_in;
      mvd <= mvd_s0;
      conceal_s0 <= conceal_in;
      conceal_ref <= conceal_s0;
    end
  end

  // Number slices so that neighbours compare by slice, not by reused slot
  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      slice_count <= '0;
      slot_id <= '0;
    end else if (recbc.valid && recbc.kind == BC_SLICE && recbc.index == '0) begin
      slice_count <= slice_count + 1'b1;
      slot_id[recbc.slice_slot] <= slice_count + 1'b1;
    end
  end

  // Keep the slice facts and RefPicList1[0] of each slot
  slice_rec_t slice_word;
  ref_entry_t col_entry;

  assign slice_word = slice_rec_t'(recbc.data);
  assign col_entry  = ref_entry_t'(recbc.data[127:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_param <= '0;
    end else if (recbc.valid && recbc.kind == BC_SLICE) begin
      if (recbc.index == '0) begin
        slice_param[recbc.slice_slot].b_slice <= (slice_word.slice_type == SLICE_B);
        slice_param[recbc.slice_slot].direct_spatial <= slice_word.direct_spatial;
        slice_param[recbc.slice_slot].direct_8x8_inference <= slice_word.direct_8x8_inference;
        slice_param[recbc.slice_slot].num_ref_l0 <= slice_word.num_ref_l0;
        slice_param[recbc.slice_slot].has_l1 <= (slice_word.num_ref_l1 != '0);
      end
      if (recbc.index == 6'(SLICE_LIST1_WORD)) begin
        slice_param[recbc.slice_slot].col_slot <= col_entry.slot;
        slice_param[recbc.slice_slot].col <= ref_fact_t'({
          col_entry.valid,
          col_entry.long_term,
          col_entry.parity,
          col_entry.serial,
          col_entry.poc_top,
          col_entry.poc_bottom
        });
      end
    end
  end

  // Keep list entries by slice slot, an even and an odd entry per word
  localparam int unsigned QUEUE_DEPTH = 16;

  typedef struct packed {
    logic [REF_TAB_ADDR_W-1:0] addr;
    ref_fact_t [1:0] fact;
  } list_write_t;

  logic ref_wr;
  logic [REF_TAB_ADDR_W-1:0] ref_wr_addr;
  ref_entry_t [1:0] ref_wr_entry;
  ref_fact_t [1:0] ref_wr_fact;
  logic [5:0] list_word;

  assign list_word = recbc.index - 6'(SLICE_LIST0_WORD);
  assign ref_wr = recbc.valid && (recbc.kind == BC_SLICE)
      && (recbc.index >= 6'(SLICE_LIST0_WORD)) && (recbc.index < 6'(SLICE_WEIGHT0_WORD));
  assign ref_wr_addr = {recbc.slice_slot, list_word[4:0]};
  assign ref_wr_entry = recbc.data;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      ref_wr_fact[e].valid = ref_wr_entry[e].valid;
      ref_wr_fact[e].long_term = ref_wr_entry[e].long_term;
      ref_wr_fact[e].parity = ref_wr_entry[e].parity;
      ref_wr_fact[e].serial = ref_wr_entry[e].serial;
      ref_wr_fact[e].poc_top = ref_wr_entry[e].poc_top;
      ref_wr_fact[e].poc_bottom = ref_wr_entry[e].poc_bottom;
    end
  end

  // Queue the list words that meet a lookup read. The broadcast cannot wait, and lookup reads go
  // ahead of it. At most one pulse falls inside a slice record, because no macroblock words are
  // broadcast during it, so at most eight lookup reads meet its 32 list words. The queue has
  // twice that room, which stays under the flop limit of a memory. Other reads wait until the
  // queue is empty.
  logic queue_push;
  logic queue_room;
  logic queue_valid;
  logic queue_pop;
  list_write_t queue_head;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic bypass;

  assign bypass = ref_wr && !queue_valid && !ref_rd_first;
  assign queue_push = ref_wr && !bypass;
  assign queue_pop = queue_valid && !ref_rd_first;
  assign ref_rd_ready = ref_rd_first || !(ref_wr || queue_valid);

  ntv_fifo #(
      .WIDTH($bits(list_write_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_push),
      .in_ready(queue_room),
      .in_data(list_write_t'({ref_wr_addr, ref_wr_fact})),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .count(queue_count)
  );

  // Write the queue head or the word itself, or read
  logic table_wr;
  logic [REF_TAB_ADDR_W-1:0] table_addr;
  ref_fact_t [1:0] table_wr_data;

  assign table_wr = bypass || queue_pop;

  always_comb begin
    table_addr = ref_rd_addr;
    table_wr_data = ref_wr_fact;
    if (queue_pop) begin
      table_addr = queue_head.addr;
      table_wr_data = queue_head.fact;
    end else if (bypass) begin
      table_addr = ref_wr_addr;
    end
  end

  ntv_ram_sp #(
      .WIDTH($bits(ref_fact_t) * 2),
      .DEPTH(REF_TAB_DEPTH)
  ) u_ref_tab (
      .clk(clk),
      .en(table_wr || ref_rd),
      .wr(table_wr),
      .addr(table_addr),
      .wr_data(table_wr_data),
      .rd_data(ref_rd_fact)
  );

  // Other record fields are used by later stages
  logic unused;
  assign unused = ^{conceal_word, list_word[5], recbc.last, slice_word, col_entry, queue_room,
                    queue_count};

endmodule
