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
    L_SPLIT_LOAD,
    L_SPLIT,
    L_SWAP,
    L_MODIFY,
    L_OUTPUT,
    L_DONE
  } state_e;

  state_e state;
  logic list1;
  logic [MAX_SLOTS-1:0] picked;
  logic sort_long;  // field lists: the long-term pass
  logic [1:0][LIST_LEN-1:0][SLOT_W:0] list;  // valid bit and table entry
  logic [1:0][LIST_LEN-1:0][1:0] parity;  // field lists only, as parity_e
  logic [1:0][IDX_W-1:0] count;
  logic [1:0][IDX_W-1:0] short_total;
  logic [IDX_W-1:0] mod_index;
  logic [IDX_W-1:0] ref_index;
  logic [17:0] pic_num_pred;

  // Frame number wrap and picture order of each entry
  logic [16:0] max_frame_num;
  assign max_frame_num = 17'd1 << ctl.seq.log2_max_frame_num;

  // Field picture numbers count fields, odd for the current parity (H.264 8.2.4.1)
  logic [17:0] max_pic_num;
  logic [17:0] curr_pic_num;
  logic [ 1:0] same_parity;
  assign max_pic_num  = 18'(max_frame_num) << ctl.field_pic;
  assign curr_pic_num = ctl.field_pic ? {1'b0, ctl.frame_num, 1'b1} : 18'(ctl.frame_num);
  assign same_parity  = ctl.bottom_field ? 2'(FIELD_BOTTOM) : 2'(FIELD_TOP);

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
  logic [MAX_SLOTS-1:0] is_long;

  always_comb begin
    for (int e = 0; e < MAX_SLOTS; e++) begin
      poc_t poc;
      logic signed [31:0] wrap;
      poc = (table_in[e].poc_top < table_in[e].poc_bottom) ? table_in[e].poc_top : table_in[e].poc_bottom;
      wrap = 32'(frame_num_wrap(table_in[e].frame_num, ctl.frame_num, max_frame_num));
      // A frame list holds frames with both fields marked. A field list sorts the frames with a
      // short-term field, then in a second pass those with a long-term field, so a frame with one
      // field of each kind is sorted in both.
      if (ctl.field_pic) begin
        is_long[e] = sort_long;
        candidate[e] = table_in[e].used && !picked[e] &&
            ((sort_long ? table_in[e].long_fields : table_in[e].short_fields) != '0);
      end else begin
        is_long[e] = (table_in[e].long_fields == 2'b11);
        candidate[e] = table_in[e].used && ((table_in[e].short_fields == 2'b11) || is_long[e]) && !picked[e];
      end
      if (is_long[e]) begin
        key[e] = {2'b10, ordered(32'(table_in[e].long_idx))};
      end else if (ctl.slice_type != SLICE_B) begin
        key[e] = {2'b00, ~ordered(wrap)};
      end else if (!list1) begin
        // A field list also puts an equal POC first
        key[e] = ((poc < cur_poc) || (ctl.field_pic && (poc == cur_poc))) ?
            {2'b00, ~ordered(poc)} : {2'b01, ordered(poc)};
      end else begin
        key[e] = (poc > cur_poc) ? {2'b00, ordered(poc)} : {2'b01, ~ordered(poc)};
      end
    end
  end

  // Smallest key among the candidates, and the nearest decoded picture (the most recent reference).
  // Both are balanced trees that keep the lower entry unless the higher one is strictly better, so
  // each returns the first best entry.
  typedef struct packed {
    logic found;
    logic [SLOT_W-1:0] entry;
    list_key_t key;
  } key_node_t;

  typedef struct packed {
    logic found;
    logic [SLOT_W-1:0] entry;
    serial_t serial;
  } newest_node_t;

  key_node_t [2*MAX_SLOTS-2:0] key_tree;
  newest_node_t [2*MAX_SLOTS-2:0] newest_tree;

  always_comb begin
    for (int e = 0; e < MAX_SLOTS; e++) begin
      key_tree[MAX_SLOTS-1+e] = '{found: candidate[e], entry: SLOT_W'(e), key: key[e]};
      newest_tree[MAX_SLOTS-1+e] = '{
          found:
          table_in[e].used
          && (
          (table_in[e].short_fields | table_in[e].long_fields) != '0
          ) && !
          table_in[e].non_existing,
          entry: SLOT_W'(e),
          serial: table_in[e].serial
      };
    end
    for (int n = MAX_SLOTS - 2; n >= 0; n--) begin
      key_tree[n] = (key_tree[2*n+2].found && (!key_tree[2*n+1].found ||
                                               (key_tree[2*n+2].key < key_tree[2*n+1].key))) ?
          key_tree[2*n+2] : key_tree[2*n+1];
      newest_tree[n] = (newest_tree[2*n+2].found && (!newest_tree[2*n+1].found ||
                                                     (newest_tree[2*n+2].serial > newest_tree[2*n+1].serial))) ?
          newest_tree[2*n+2] : newest_tree[2*n+1];
    end
  end

  logic found;
  logic [SLOT_W-1:0] best;
  logic [SLOT_W:0] substitute;
  assign found = key_tree[0].found;
  assign best = key_tree[0].found ? key_tree[0].entry : '0;
  assign substitute = newest_tree[0].found ? {1'b1, newest_tree[0].entry} : '0;

  // Field lists: the frame list split by parity and interleaved, same parity first (H.264 8.2.4.2.5)
  logic [LIST_LEN-1:0][SLOT_W:0] frames;
  logic split_long;
  logic split_turn;
  logic [1:0][IDX_W-1:0] cursor;  // same parity, opposite parity
  logic [1:0] next_found;
  logic [1:0][IDX_W-1:0] next_at;

  always_comb begin
    logic [IDX_W-1:0] limit;
    logic [1:0] bit_of;
    logic [SLOT_W-1:0] e;
    limit = split_long ? count[list1] : short_total[list1];
    for (int t = 0; t < 2; t++) begin
      bit_of = (t == 0) ? same_parity : ~same_parity;
      next_found[t] = 1'b0;
      next_at[t] = '0;
      for (int i = LIST_LEN - 1; i >= 0; i--) begin
        e = frames[i][SLOT_W-1:0];
        if ((IDX_W'(i) >= cursor[t]) && (IDX_W'(i) < limit) && frames[i][SLOT_W] &&
            (((split_long ? table_in[e].long_fields : table_in[e].short_fields) & bit_of) != '0)) begin
          next_found[t] = 1'b1;
          next_at[t] = IDX_W'(i);
        end
      end
    end
  end

  logic split_pick;
  logic split_side;
  assign split_side = next_found[split_turn] ? split_turn : !split_turn;
  assign split_pick = next_found[0] || next_found[1];

  // One modification step
  list_mod_t op;
  logic [5:0] active;
  logic [17:0] pred_next;
  logic signed [18:0] pic_num;
  logic mod_found;
  logic [SLOT_W-1:0] mod_slot;
  logic [1:0] mod_parity;
  logic [LIST_LEN-1:0][SLOT_W:0] modified;
  logic [LIST_LEN-1:0][1:0] modified_parity;

  assign op = list1 ? ctl.mods_l1[mod_index] : ctl.mods_l0[mod_index];
  assign active = list1 ? ctl.num_ref_l1 : ctl.num_ref_l0;

  always_comb begin
    logic [17:0] diff;
    logic [LIST_LEN-1:0][SLOT_W:0] shifted;
    logic [LIST_LEN-1:0][1:0] shifted_parity;
    logic signed [18:0] number;
    logic [1:0] marks;
    logic [IDX_W-1:0] duplicate;
    logic has_duplicate;
    diff = 18'(op.value) + 18'd1;
    if (op.idc == 2'd0) begin
      pred_next = (pic_num_pred < diff) ? pic_num_pred + max_pic_num - diff : pic_num_pred - diff;
    end else begin
      pred_next = (pic_num_pred + diff >= max_pic_num) ? pic_num_pred + diff - max_pic_num :
          pic_num_pred + diff;
    end
    pic_num = (pred_next > curr_pic_num) ? 19'(pred_next) - 19'(max_pic_num) : 19'(pred_next);
    if (op.idc == 2'd2) begin
      pic_num = 19'(op.value);
    end

    // Frames match on one number, fields on one per parity
    mod_found  = 1'b0;
    mod_slot   = '0;
    mod_parity = ctl.field_pic ? same_parity : 2'(FIELD_FRAME);
    for (int e = 0; e < MAX_SLOTS; e++) begin
      for (int p = 1; p <= 2; p++) begin
        number = (op.idc == 2'd2) ? 19'(table_in[e].long_idx) :
            19'(frame_num_wrap(table_in[e].frame_num, ctl.frame_num, max_frame_num));
        if (ctl.field_pic) begin
          number = {number[17:0], (2'(p) == same_parity)};
        end
        marks = (op.idc == 2'd2) ? table_in[e].long_fields : table_in[e].short_fields;
        if (table_in[e].used && (ctl.field_pic ? ((marks & 2'(p)) != '0) : ((p == 1) && (marks == 2'b11))) &&
            (number == pic_num)) begin
          mod_found  = 1'b1;
          mod_slot   = SLOT_W'(e);
          mod_parity = ctl.field_pic ? 2'(p) : 2'(FIELD_FRAME);
        end
      end
    end

    // Insert at ref_index and drop the later copy of the same picture
    for (int i = 0; i < LIST_LEN; i++) begin
      if (IDX_W'(i) < ref_index) begin
        shifted[i] = list[list1][i];
        shifted_parity[i] = parity[list1][i];
      end else if (IDX_W'(i) == ref_index) begin
        shifted[i] = {mod_found, mod_slot};
        shifted_parity[i] = mod_parity;
      end else begin
        shifted[i] = list[list1][i-1];
        shifted_parity[i] = parity[list1][i-1];
      end
    end
    has_duplicate = 1'b0;
    duplicate = IDX_W'(LIST_LEN);
    for (int i = LIST_LEN - 1; i >= 0; i--) begin
      if ((IDX_W'(i) > ref_index) && (IDX_W'(i) <= IDX_W'(active)) && mod_found &&
          (shifted[i] == {1'b1, mod_slot}) && (shifted_parity[i] == mod_parity)) begin
        has_duplicate = 1'b1;
        duplicate = IDX_W'(i);
      end
    end
    for (int i = 0; i < LIST_LEN; i++) begin
      if (has_duplicate && (IDX_W'(i) >= duplicate) && (i + 1 < LIST_LEN)) begin
        modified[i] = shifted[i+1];
        modified_parity[i] = shifted_parity[i+1];
      end else begin
        modified[i] = shifted[i];
        modified_parity[i] = shifted_parity[i];
      end
    end
  end

  // Walk: sort, swap, modify, then output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= L_IDLE;
      list1 <= 1'b0;
      picked <= '0;
      sort_long <= 1'b0;
      count <= '0;
      short_total <= '0;
      mod_index <= '0;
      ref_index <= '0;
      pic_num_pred <= '0;
      split_long <= 1'b0;
      split_turn <= 1'b0;
      cursor <= '0;
      substituted <= 1'b0;
    end else begin
      case (state)
        L_IDLE: begin
          if (start) begin
            list1 <= 1'b0;
            picked <= '0;
            sort_long <= 1'b0;
            count <= '0;
            short_total <= '0;
            list <= '0;
            parity <= '0;
            state <= (ctl.slice_type == SLICE_I) ? L_OUTPUT : L_SORT;
          end
        end
        L_SORT: begin
          if (found) begin
            picked[best] <= 1'b1;
            list[list1][count[list1]] <= {1'b1, best};
            count[list1] <= count[list1] + 1'b1;
            if (!is_long[best]) begin
              short_total[list1] <= short_total[list1] + 1'b1;
            end
          end else if (ctl.field_pic && !sort_long) begin
            sort_long <= 1'b1;
            picked <= '0;
          end else if (ctl.field_pic) begin
            state <= L_SPLIT_LOAD;
          end else if (!list1 && (ctl.slice_type == SLICE_B)) begin
            list1  <= 1'b1;
            picked <= '0;
          end else begin
            state <= L_SWAP;
          end
        end

        // Split the frame list of a field picture by parity
        L_SPLIT_LOAD: begin
          frames <= list[list1];
          list[list1] <= '0;
          count[list1] <= '0;
          cursor <= '0;
          split_long <= 1'b0;
          split_turn <= 1'b0;
          state <= L_SPLIT;
        end
        L_SPLIT: begin
          if (split_pick) begin
            if (count[list1] < IDX_W'(LIST_LEN)) begin
              list[list1][count[list1]] <= frames[next_at[split_side]];
              parity[list1][count[list1]] <= split_side ? ~same_parity : same_parity;
              count[list1] <= count[list1] + 1'b1;
            end
            cursor[split_side] <= next_at[split_side] + 1'b1;
            split_turn <= !split_side;
          end else if (!split_long) begin
            split_long <= 1'b1;
            split_turn <= 1'b0;
            cursor <= {short_total[list1], short_total[list1]};
          end else if (!list1 && (ctl.slice_type == SLICE_B)) begin
            list1 <= 1'b1;
            picked <= '0;
            sort_long <= 1'b0;
            state <= L_SORT;
          end else begin
            state <= L_SWAP;
          end
        end
        L_SWAP: begin
          // A list 1 equal to list 0 with more than one entry has its first two swapped
          if ((ctl.slice_type == SLICE_B) && (count[1] > 6'd1) && (list[0] == list[1]) &&
              (parity[0] == parity[1])) begin
            list[1][0]   <= list[1][1];
            list[1][1]   <= list[1][0];
            parity[1][0] <= parity[1][1];
            parity[1][1] <= parity[1][0];
          end
          list1 <= 1'b0;
          mod_index <= '0;
          ref_index <= '0;
          pic_num_pred <= curr_pic_num;
          state <= L_MODIFY;
        end
        L_MODIFY: begin
          if ((list1 ? ctl.mod_l1 : ctl.mod_l0) && (op.idc != 2'd3) && (mod_index < 6'(MAX_LIST_MODS))) begin
            list[list1] <= modified;
            parity[list1] <= modified_parity;
            ref_index <= ref_index + 1'b1;
            mod_index <= mod_index + 1'b1;
            if (op.idc != 2'd2) begin
              pic_num_pred <= pred_next;
            end
          end else if (!list1 && (ctl.slice_type == SLICE_B)) begin
            list1 <= 1'b1;
            mod_index <= '0;
            ref_index <= '0;
            pic_num_pred <= curr_pic_num;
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
                // A substitute in a field list takes the current parity
                lists[l][i].parity <= !ctl.field_pic ? FIELD_FRAME :
                    parity_e'(missing ? same_parity : parity[l][i]);
                lists[l][i].long_term <= !ctl.field_pic ? (table_in[item[SLOT_W-1:0]].long_fields == 2'b11) :
                    ((table_in[item[SLOT_W-1:0]].long_fields & (missing ? same_parity : parity[l][i])) != '0);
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
