// Reference list construction
module ntv_dpb_list
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input dpb_entry_t [MAX_SLOTS-1:0] table_in,
    input slice_ctl_t ctl,
    input poc_t cur_poc,
    output logic done,
    output ref_entry_t [1:0][MAX_REFS-1:0] lists,
    output logic substituted
);

  localparam int unsigned LIST_LEN = MAX_REFS + 1;
  localparam int unsigned IDX_W = 6;

  typedef enum logic [2:0] {
    L_IDLE,
    L_SORT,
    L_SWAP,
    L_MODIFY,
    L_OUTPUT,
    L_DONE
  } state_e;

  state_e state;
  logic list1;
  logic [MAX_SLOTS-1:0] picked;
  logic [1:0][LIST_LEN-1:0][SLOT_W:0] list;  // valid bit and slot
  logic [1:0][IDX_W-1:0] count;
  logic [IDX_W-1:0] mod_index;
  logic [IDX_W-1:0] ref_index;
  logic [16:0] pic_num_pred;

  // Frame number wrap and picture order of each entry
  logic [16:0] max_frame_num;
  assign max_frame_num = 17'd1 << ctl.seq.log2_max_frame_num;

  function automatic logic signed [17:0] frame_num_wrap(
      input logic [15:0] frame_num, input logic [15:0] current, input logic [16:0] max_num);
    if (frame_num > current) begin
      return 18'(frame_num) - 18'(max_num);
    end
    return 18'(frame_num);
  endfunction

  function automatic logic [31:0] ordered(input logic signed [31:0] value);
    return value ^ 32'h8000_0000;
  endfunction

  // Sort keys of the candidates for the list being built
  list_key_t [MAX_SLOTS-1:0] key;
  logic [MAX_SLOTS-1:0] candidate;

  always_comb begin
    for (int e = 0; e < MAX_SLOTS; e++) begin
      poc_t poc;
      logic signed [31:0] wrap;
      poc = (table_in[e].poc_top < table_in[e].poc_bottom) ? table_in[e].poc_top : table_in[e].poc_bottom;
      wrap = 32'(frame_num_wrap(table_in[e].frame_num, ctl.frame_num, max_frame_num));
      candidate[e] = table_in[e].used && (table_in[e].short_ref || table_in[e].long_ref) && !picked[e];
      if (table_in[e].long_ref) begin
        key[e] = {2'b10, ordered(32'(table_in[e].long_idx))};
      end else if (ctl.slice_type != SLICE_B) begin
        key[e] = {2'b00, ~ordered(wrap)};
      end else if (!list1) begin
        key[e] = (poc < cur_poc) ? {2'b00, ~ordered(poc)} : {2'b01, ordered(poc)};
      end else begin
        key[e] = (poc > cur_poc) ? {2'b00, ordered(poc)} : {2'b01, ~ordered(poc)};
      end
    end
  end

  // Smallest key among the candidates
  logic found;
  logic [SLOT_W-1:0] best;

  always_comb begin
    list_key_t best_key;
    found = 1'b0;
    best = '0;
    best_key = '1;
    for (int e = 0; e < MAX_SLOTS; e++) begin
      if (candidate[e] && (!found || (key[e] < best_key))) begin
        found = 1'b1;
        best = SLOT_W'(e);
        best_key = key[e];
      end
    end
  end

  // Nearest decoded picture: the most recent reference
  logic [SLOT_W:0] substitute;
  always_comb begin
    serial_t newest;
    substitute = '0;
    newest = '0;
    for (int e = 0; e < MAX_SLOTS; e++) begin
      if (table_in[e].used && (table_in[e].short_ref || table_in[e].long_ref) &&
          !table_in[e].non_existing && (!substitute[SLOT_W] || (table_in[e].serial > newest))) begin
        substitute = {1'b1, SLOT_W'(e)};
        newest = table_in[e].serial;
      end
    end
  end

  // One modification step
  list_mod_t op;
  logic [5:0] active;
  logic [16:0] pred_next;
  logic signed [17:0] pic_num;
  logic mod_found;
  logic [SLOT_W-1:0] mod_slot;
  logic [LIST_LEN-1:0][SLOT_W:0] modified;

  assign op = list1 ? ctl.mods_l1[mod_index] : ctl.mods_l0[mod_index];
  assign active = list1 ? ctl.num_ref_l1 : ctl.num_ref_l0;

  always_comb begin
    logic [16:0] diff;
    logic [LIST_LEN-1:0][SLOT_W:0] shifted;
    logic [IDX_W-1:0] duplicate;
    logic has_duplicate;
    diff = op.value + 17'd1;
    if (op.idc == 2'd0) begin
      pred_next = (pic_num_pred < diff) ? pic_num_pred + max_frame_num - diff : pic_num_pred - diff;
    end else begin
      pred_next = (pic_num_pred + diff >= max_frame_num) ? pic_num_pred + diff - max_frame_num :
          pic_num_pred + diff;
    end
    pic_num = (pred_next > 17'(ctl.frame_num)) ? 18'(pred_next) - 18'(max_frame_num) : 18'(pred_next);

    mod_found = 1'b0;
    mod_slot = '0;
    for (int e = 0; e < MAX_SLOTS; e++) begin
      if (table_in[e].used) begin
        if ((op.idc == 2'd2) ? (table_in[e].long_ref && (17'(table_in[e].long_idx) == op.value)) :
            (table_in[e].short_ref &&
             (frame_num_wrap(
                table_in[e].frame_num, ctl.frame_num, max_frame_num
            ) == pic_num))) begin
          mod_found = 1'b1;
          mod_slot  = SLOT_W'(e);
        end
      end
    end

    // Insert at ref_index and drop the later copy of the same picture
    for (int i = 0; i < LIST_LEN; i++) begin
      if (IDX_W'(i) < ref_index) begin
        shifted[i] = list[list1][i];
      end else if (IDX_W'(i) == ref_index) begin
        shifted[i] = {mod_found, mod_slot};
      end else begin
        shifted[i] = list[list1][i-1];
      end
    end
    has_duplicate = 1'b0;
    duplicate = IDX_W'(LIST_LEN);
    for (int i = LIST_LEN - 1; i >= 0; i--) begin
      if ((IDX_W'(i) > ref_index) && (IDX_W'(i) <= IDX_W'(active)) && mod_found &&
          (shifted[i] == {1'b1, mod_slot})) begin
        has_duplicate = 1'b1;
        duplicate = IDX_W'(i);
      end
    end
    for (int i = 0; i < LIST_LEN; i++) begin
      if (has_duplicate && (IDX_W'(i) >= duplicate) && (i + 1 < LIST_LEN)) begin
        modified[i] = shifted[i+1];
      end else begin
        modified[i] = shifted[i];
      end
    end
  end

  // Walk: sort, swap, modify, then output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= L_IDLE;
      list1 <= 1'b0;
      picked <= '0;
      count <= '0;
      mod_index <= '0;
      ref_index <= '0;
      pic_num_pred <= '0;
      substituted <= 1'b0;
    end else begin
      case (state)
        L_IDLE: begin
          if (start) begin
            list1  <= 1'b0;
            picked <= '0;
            count  <= '0;
            list   <= '0;
            state  <= (ctl.slice_type == SLICE_I) ? L_OUTPUT : L_SORT;
          end
        end
        L_SORT: begin
          if (found) begin
            picked[best] <= 1'b1;
            list[list1][count[list1]] <= {1'b1, best};
            count[list1] <= count[list1] + 1'b1;
          end else if (!list1 && (ctl.slice_type == SLICE_B)) begin
            list1  <= 1'b1;
            picked <= '0;
          end else begin
            state <= L_SWAP;
          end
        end
        L_SWAP: begin
          // A list 1 equal to list 0 with more than one entry has its first two swapped
          if ((ctl.slice_type == SLICE_B) && (count[1] > 6'd1) && (list[0] == list[1])) begin
            list[1][0] <= list[1][1];
            list[1][1] <= list[1][0];
          end
          list1 <= 1'b0;
          mod_index <= '0;
          ref_index <= '0;
          pic_num_pred <= 17'(ctl.frame_num);
          state <= L_MODIFY;
        end
        L_MODIFY: begin
          if ((list1 ? ctl.mod_l1 : ctl.mod_l0) && (op.idc != 2'd3) && (mod_index < 6'(MAX_LIST_MODS))) begin
            list[list1] <= modified;
            ref_index   <= ref_index + 1'b1;
            mod_index   <= mod_index + 1'b1;
            if (op.idc != 2'd2) begin
              pic_num_pred <= pred_next;
            end
          end else if (!list1 && (ctl.slice_type == SLICE_B)) begin
            list1 <= 1'b1;
            mod_index <= '0;
            ref_index <= '0;
            pic_num_pred <= 17'(ctl.frame_num);
          end else begin
            state <= L_OUTPUT;
          end
        end
        L_OUTPUT: begin
          substituted <= 1'b0;
          for (int l = 0; l < 2; l++) begin
            for (int i = 0; i < MAX_REFS; i++) begin
              logic [SLOT_W:0] item;
              logic missing;
              // An empty entry takes the nearest decoded picture; a gap frame already points at one
              missing = !list[l][i][SLOT_W];
              item = missing ? substitute : list[l][i];
              lists[l][i] <= '0;
              if (IDX_W'(i) < IDX_W'(l == 0 ? ctl.num_ref_l0 : ctl.num_ref_l1)) begin
                lists[l][i].valid <= item[SLOT_W];
                lists[l][i].substitute <= item[SLOT_W] &&
                    (missing || table_in[item[SLOT_W-1:0]].non_existing);
                if (missing || table_in[item[SLOT_W-1:0]].non_existing) begin
                  substituted <= 1'b1;
                end
                lists[l][i].errored <= item[SLOT_W] && table_in[item[SLOT_W-1:0]].errored;
                lists[l][i].slot <= table_in[item[SLOT_W-1:0]].slot;
                lists[l][i].serial <= table_in[item[SLOT_W-1:0]].serial;
                lists[l][i].poc_top <= table_in[item[SLOT_W-1:0]].poc_top;
                lists[l][i].poc_bottom <= table_in[item[SLOT_W-1:0]].poc_bottom;
                lists[l][i].long_term <= table_in[item[SLOT_W-1:0]].long_ref;
                lists[l][i].parity <= FIELD_FRAME;
              end
            end
          end
          state <= L_DONE;
        end
        default: begin
          state <= L_IDLE;
        end
      endcase
    end
  end

  assign done = (state == L_DONE);

  // Slice fields the lists do not use
  logic unused;
  assign unused = ^ctl;

endmodule
