// Parameter set store
module ntv_nal_store
  import ntv_pkg::*;
  import ntv_nal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_mem_rd_if.client ps_rd,
    ntv_mem_wr_if.client ps_wr,
    ntv_ctxtab_if.user ctxtab,

    // Building a parameter set
    input logic build_start,
    input logic build_pps,
    input logic list_wr,
    input logic [2:0] list_index,
    input logic [5:0] list_pos,
    input logic [7:0] list_value,
    input logic list_fill,
    input logic [1:0] list_fill_src,  // 0 flat, 1 default, 2 previous list
    input logic offset_wr,
    input logic [7:0] offset_index,
    input logic signed [31:0] offset_value,
    input logic commit,
    input ctx_t commit_ctx,
    input job_t commit_job,
    input logic [7:0] commit_id,
    input seq_info_t commit_seq,
    input sps_extra_t commit_extra,
    input pps_fields_t commit_pps,
    output logic commit_busy,

    // Activation at a slice
    input logic act_req,
    input ctx_t act_ctx,
    input job_t act_job,
    input logic [7:0] act_pps_id,
    input logic act_idr,
    output logic act_done,
    output logic act_fail,
    output logic act_unsupported,
    output pps_fields_t act_pps,
    output seq_info_t act_seq,
    output list_set_t act_lists,

    // Context clear
    input logic clear_req,
    input ctx_t clear_ctx,

    // Context reset fence
    input  logic fence,
    input  ctx_t fence_ctx,
    output logic fence_busy,

    // POC type 1 table of the active SPS
    input logic poc_offset_req,
    input logic [7:0] poc_offset_index,
    output logic signed [31:0] poc_offset
);

  localparam int unsigned ENTRIES = 2;
  localparam int unsigned WORD_W = 256;

  // SPS entries
  logic [ENTRIES-1:0] sps_valid;
  ctx_t [ENTRIES-1:0] sps_ctx;
  logic [ENTRIES-1:0][4:0] sps_id;
  logic [ENTRIES-1:0] sps_alt;
  seq_info_t [ENTRIES-1:0] sps_seq;
  sps_extra_t [ENTRIES-1:0] sps_extra;
  list_set_t [ENTRIES-1:0] sps_lists;

  // PPS entries
  logic [ENTRIES-1:0] pps_valid;
  ctx_t [ENTRIES-1:0] pps_ctx;
  pps_fields_t [ENTRIES-1:0] pps_fields;
  list_set_t [ENTRIES-1:0] pps_lists;

  // Context state
  logic [NUM_CTX-1:0][NUM_SPS-1:0] sps_stored;
  logic [NUM_CTX-1:0][NUM_PPS-1:0] pps_stored;
  logic [NUM_CTX-1:0] active_valid;
  logic [NUM_CTX-1:0][4:0] active_id;
  logic [NUM_CTX-1:0][31:0] active_hash;
  logic [NUM_CTX-1:0] pend_valid;
  logic [NUM_CTX-1:0][4:0] pend_id;

  logic ld_start;
  logic ld_start_pps;
  logic wr_start;
  logic wr_busy;
  ctx_t wr_busy_ctx;
  logic wr_drained;
  logic wr_entry;
  logic wr_ram_read;
  logic [4:0] wr_ram_word;
  // Current entries: the ones the last slice used
  logic cur_sps;
  logic cur_pps;
  logic build_entry;
  logic build_is_pps;

  // Offset table RAM
  logic ram_wr_en;
  logic [5:0] ram_wr_addr;
  logic [WORD_W-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [5:0] ram_rd_addr;
  logic [WORD_W-1:0] ram_rd_data;

  logic [ENTRIES-1:0] bank_wr;
  logic [ENTRIES-1:0] bank_en;
  logic [ENTRIES-1:0][WORD_W-1:0] bank_rd_data;
  logic rd_bank;

  // One single-port RAM per entry. The POC reads use the current SPS while builds and loads fill
  // the other entry, and the writer's reads wait for any write to their entry.
  for (genvar index = 0; index < ENTRIES; index++) begin : g_offsets
    assign bank_wr[index] = ram_wr_en && (ram_wr_addr[5] == 1'(index));
    assign bank_en[index] = bank_wr[index] || (ram_rd_en && (ram_rd_addr[5] == 1'(index)));

    ntv_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(OFFSET_WORDS)
    ) u_offsets (
        .clk(clk),
        .en(bank_en[index]),
        .wr(bank_wr[index]),
        .addr(bank_wr[index] ? ram_wr_addr[4:0] : ram_rd_addr[4:0]),
        .wr_data(ram_wr_data),
        .rd_data(bank_rd_data[index])
    );
  end

  // Steer the entry that was read; its data holds until the next read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_bank <= 1'b0;
    end else if (ram_rd_en) begin
      rd_bank <= ram_rd_addr[5];
    end
  end

  assign ram_rd_data = bank_rd_data[rd_bank];

  // Offsets gather eight to a word while an SPS is parsed
  logic [7:0][31:0] gather;
  logic [4:0] gather_word;
  logic gather_dirty;

  // Loader state
  typedef enum logic [1:0] {
    LD_IDLE,
    LD_WAIT,
    LD_RUN
  } ld_state_e;

  ld_state_e ld_state;
  logic ld_pps;
  logic ld_entry;
  addr_t ld_base;
  logic [4:0] ld_req_count;
  logic [4:0] ld_rsp_count;
  logic [5:0] ld_rsp_word;
  logic ld_held;
  logic ld_last;

  // Activation state
  typedef enum logic [2:0] {
    ACT_IDLE,
    ACT_PPS,
    ACT_SETUP,
    ACT_SPS,
    ACT_RESOLVE,
    ACT_DONE
  } act_state_e;

  act_state_e act_state;
  logic act_pps_entry;
  logic act_sps_entry;
  logic act_need_alt;
  logic [4:0] act_sps_id;
  logic act_copy_back;
  logic act_good;
  logic act_unsup;
  logic act_loaded;
  logic act_fenced;

  // A fence of the slice's context stops its activation and load
  assign act_fenced = fence && (fence_ctx == act_ctx);

  localparam list_set_t FLAT_SET = {LIST_WORDS{{32{8'd16}}}};

  // Lookups
  logic pps_hit;
  logic pps_hit_entry;
  logic sps_hit;
  logic sps_hit_entry;

  always_comb begin
    pps_hit = 1'b0;
    pps_hit_entry = 1'b0;
    sps_hit = 1'b0;
    sps_hit_entry = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pps_valid[e] && (pps_ctx[e] == act_ctx) && (pps_fields[e].pps_id == act_pps_id)) begin
        pps_hit = 1'b1;
        pps_hit_entry = 1'(e);
      end
      if (sps_valid[e] && (sps_ctx[e] == act_ctx) && (sps_id[e] == act_sps_id) &&
          (sps_alt[e] == act_need_alt)) begin
        sps_hit = 1'b1;
        sps_hit_entry = 1'(e);
      end
    end
  end

  // Resolved matrices after the fall-back rules (H.264 Table 7-2)
  function automatic list_set_t resolve(input list_set_t seq_lists, input list_set_t pic_lists,
                                        input logic pic_present, input logic transform_8x8,
                                        input logic [7:0] list_present,
                                        input logic [7:0] list_default, input logic seq_present);
    list_set_t result;
    logic [511:0] previous;
    logic [511:0] chosen;
    if (!pic_present) begin
      return seq_lists;
    end
    result   = seq_lists;
    previous = '0;
    for (int i = 0; i < 8; i++) begin
      if ((i >= 6) && !transform_8x8) begin
        chosen = get_list(seq_lists, 3'(i));
      end else if (list_present[i]) begin
        chosen = list_default[i] ? default_list(3'(i)) : get_list(pic_lists, 3'(i));
      end else if ((i == 0) || (i == 3) || (i >= 6)) begin
        chosen = seq_present ? get_list(seq_lists, 3'(i)) : default_list(3'(i));
      end else begin
        chosen = previous;
      end
      result   = put_list(result, 3'(i), chosen);
      previous = chosen;
    end
    return result;
  endfunction

  // Busy while a write is queued or running
  assign commit_busy = wr_busy || act_copy_back;

  // Commit decision for an SPS
  logic commit_same;
  logic commit_pending;
  assign commit_same = active_valid[commit_ctx] && (active_id[commit_ctx] == commit_id[4:0]) &&
      (active_hash[commit_ctx] == commit_extra.hash);
  assign commit_pending = active_valid[commit_ctx] && (active_id[commit_ctx] == commit_id[4:0]) &&
      !commit_same;

  // Offset RAM ports
  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = gather;
    if (ld_state == LD_RUN && ps_rd.rsp_valid && !ld_pps && (ld_rsp_word >= 6'(SPS_WORD_OFFSETS))) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = {ld_entry, ld_rsp_word[4:0]};
      ram_wr_data = ps_rd.rsp_data;
    end else if (offset_wr && gather_dirty && (offset_index[7:3] != gather_word)) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = {build_entry, gather_word};
    end else if (commit && gather_dirty) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = {build_entry, gather_word};
    end
    ram_rd_en = poc_offset_req || wr_ram_read;
    if (poc_offset_req) begin
      ram_rd_addr = {cur_sps, poc_offset_index[7:3]};
    end else begin
      ram_rd_addr = {wr_entry, wr_ram_word};
    end
  end

  logic [2:0] poc_offset_sel;
  always_ff @(posedge clk) begin
    poc_offset_sel <= poc_offset_index[2:0];
  end
  assign poc_offset = ram_rd_data[32*poc_offset_sel+:32];

  // Entry updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sps_valid <= '0;
      pps_valid <= '0;
      sps_stored <= '0;
      pps_stored <= '0;
      active_valid <= '0;
      pend_valid <= '0;
      cur_sps <= 1'b0;
      cur_pps <= 1'b0;
      build_entry <= 1'b1;
      build_is_pps <= 1'b0;
      gather_dirty <= 1'b0;
      gather_word <= '0;
      act_state <= ACT_IDLE;
      act_copy_back <= 1'b0;
      act_good <= 1'b0;
      act_unsup <= 1'b0;
      act_loaded <= 1'b0;
    end else begin
      // Start building into the entry the last slice did not use
      if (build_start) begin
        build_is_pps <= build_pps;
        gather_dirty <= 1'b0;
        gather_word  <= '0;
        if (build_pps) begin
          build_entry <= !cur_pps;
          pps_valid[!cur_pps] <= 1'b0;
          pps_lists[!cur_pps] <= '0;
        end else begin
          build_entry <= !cur_sps;
          sps_valid[!cur_sps] <= 1'b0;
          sps_lists[!cur_sps] <= '0;
        end
      end

      // List bytes and fills
      if (list_wr) begin
        if (build_is_pps) begin
          pps_lists[build_entry] <= put_list(
              pps_lists[build_entry],
              list_index,
              get_list(
                  pps_lists[build_entry], list_index) | (512'(list_value) << {list_pos, 3'b000})
          );
        end else begin
          sps_lists[build_entry] <= put_list(
              sps_lists[build_entry],
              list_index,
              get_list(
                  sps_lists[build_entry], list_index) | (512'(list_value) << {list_pos, 3'b000})
          );
        end
      end
      if (list_fill) begin
        case (list_fill_src)
          2'd0:
          sps_lists[build_entry] <= put_list(
              sps_lists[build_entry],
              list_index,
              list_index[2] && list_index[1] ? FLAT_8X8 : {384'd0, FLAT_4X4}
          );
          2'd1:
          sps_lists[build_entry] <= put_list(
              sps_lists[build_entry], list_index, default_list(list_index)
          );
          default:
          sps_lists[build_entry] <= put_list(
              sps_lists[build_entry],
              list_index,
              get_list(
                  sps_lists[build_entry], list_index - 3'd1)
          );
        endcase
      end

      // Offsets
      if (offset_wr) begin
        gather_word  <= offset_index[7:3];
        gather_dirty <= 1'b1;
      end

      // Commit a parsed parameter set
      if (commit) begin
        gather_dirty <= 1'b0;
        if (build_is_pps) begin
          pps_valid[build_entry] <= 1'b1;
          pps_ctx[build_entry] <= commit_ctx;
          pps_fields[build_entry] <= commit_pps;
          pps_stored[commit_ctx][commit_id] <= 1'b1;
          if (pps_valid[!build_entry] && (pps_ctx[!build_entry] == commit_ctx) &&
              (pps_fields[!build_entry].pps_id == commit_id)) begin
            pps_valid[!build_entry] <= 1'b0;
          end
        end else if (commit_same) begin
          pend_valid[commit_ctx] <= 1'b0;
        end else begin
          sps_valid[build_entry] <= 1'b1;
          sps_ctx[build_entry] <= commit_ctx;
          sps_id[build_entry] <= commit_id[4:0];
          sps_alt[build_entry] <= commit_pending;
          sps_seq[build_entry] <= commit_seq;
          sps_extra[build_entry] <= commit_extra;
          if (sps_valid[!build_entry] && (sps_ctx[!build_entry] == commit_ctx) &&
              (sps_id[!build_entry] == commit_id[4:0]) && (sps_alt[!build_entry] == commit_pending)) begin
            sps_valid[!build_entry] <= 1'b0;
          end
          if (commit_pending) begin
            pend_valid[commit_ctx] <= 1'b1;
            pend_id[commit_ctx] <= commit_id[4:0];
          end else begin
            sps_stored[commit_ctx][commit_id[4:0]] <= 1'b1;
            if (pend_id[commit_ctx] == commit_id[4:0]) begin
              pend_valid[commit_ctx] <= 1'b0;
            end
          end
        end
      end

      // The load target is invalid until its last word
      if (ld_start) begin
        if (ld_start_pps) begin
          pps_valid[!cur_pps] <= 1'b0;
        end else begin
          sps_valid[!cur_sps] <= 1'b0;
        end
      end

      // Loaded words
      if (ld_state == LD_RUN && ps_rd.rsp_valid) begin
        if (ld_pps) begin
          if (ld_rsp_word == 6'd0) begin
            pps_fields[ld_entry] <= pps_fields_t'(ps_rd.rsp_data);
          end else if (ld_rsp_word >= 6'(PS_WORD_LISTS) && ld_rsp_word < 6'(PS_WORD_LISTS + LIST_WORDS)) begin
            pps_lists[ld_entry][ld_rsp_word-6'(PS_WORD_LISTS)] <= ps_rd.rsp_data;
          end
        end else begin
          if (ld_rsp_word == 6'(SPS_WORD_SEQ)) begin
            sps_seq[ld_entry] <= seq_info_t'(ps_rd.rsp_data);
          end else if (ld_rsp_word == 6'(SPS_WORD_EXTRA)) begin
            sps_extra[ld_entry] <= sps_extra_t'(ps_rd.rsp_data);
          end else if (ld_rsp_word >= 6'(PS_WORD_LISTS) && ld_rsp_word < 6'(PS_WORD_LISTS + LIST_WORDS)) begin
            sps_lists[ld_entry][ld_rsp_word-6'(PS_WORD_LISTS)] <= ps_rd.rsp_data;
          end
        end
        if (ld_last && !act_fenced) begin
          if (ld_pps) begin
            pps_valid[ld_entry] <= 1'b1;
            pps_ctx[ld_entry]   <= act_ctx;
          end else begin
            sps_valid[ld_entry] <= 1'b1;
            sps_ctx[ld_entry] <= act_ctx;
            sps_id[ld_entry] <= act_sps_id;
            sps_alt[ld_entry] <= act_need_alt;
          end
        end
      end

      // Activation
      case (act_state)
        ACT_IDLE: begin
          act_good   <= 1'b0;
          act_unsup  <= 1'b0;
          act_loaded <= 1'b0;
          if (act_req && !act_copy_back) begin
            act_state <= ACT_PPS;
          end
        end
        ACT_PPS: begin
          if (pps_hit) begin
            act_pps_entry <= pps_hit_entry;
            act_loaded <= 1'b0;
            act_state <= ACT_SETUP;
          end else if (!pps_stored[act_ctx][act_pps_id] ||
                       ((act_loaded || act_fenced) && ld_state == LD_IDLE)) begin
            act_state <= ACT_DONE;
          end else if (ld_start) begin
            act_loaded <= 1'b1;
          end
        end
        ACT_SETUP: begin
          act_sps_id <= pps_fields[act_pps_entry].sps_id;
          act_need_alt <= act_idr && pend_valid[act_ctx] &&
              (pend_id[act_ctx] == pps_fields[act_pps_entry].sps_id);
          act_unsup <= !pps_fields[act_pps_entry].usable;
          act_state <= pps_fields[act_pps_entry].usable ? ACT_SPS : ACT_DONE;
        end
        ACT_SPS: begin
          if (sps_hit && ld_state == LD_IDLE) begin
            act_sps_entry <= sps_hit_entry;
            act_state <= ACT_RESOLVE;
          end else if ((!act_need_alt && !sps_stored[act_ctx][act_sps_id]) ||
                       ((act_loaded || act_fenced) && ld_state == LD_IDLE)) begin
            act_state <= ACT_DONE;
          end else if (ld_start) begin
            act_loaded <= 1'b1;
          end
        end
        ACT_RESOLVE: begin
          act_good <= sps_seq[act_sps_entry].usable;
          act_unsup <= !sps_seq[act_sps_entry].usable;
          cur_pps <= act_pps_entry;
          cur_sps <= act_sps_entry;
          act_lists <= resolve(
              sps_extra[act_sps_entry].scaling_present ? sps_lists[act_sps_entry] : FLAT_SET,
              pps_lists[act_pps_entry],
              pps_fields[act_pps_entry].scaling_present,
              pps_fields[act_pps_entry].transform_8x8_mode,
              pps_fields[act_pps_entry].list_present,
              pps_fields[act_pps_entry].list_default,
              sps_extra[act_sps_entry].scaling_present
          );
          active_valid[act_ctx] <= 1'b1;
          active_id[act_ctx] <= act_sps_id;
          active_hash[act_ctx] <= sps_extra[act_sps_entry].hash;
          if (act_need_alt) begin
            // The pending SPS takes effect: copy it back to its own record
            pend_valid[act_ctx] <= 1'b0;
            sps_stored[act_ctx][act_sps_id] <= 1'b1;
            sps_alt[act_sps_entry] <= 1'b0;
            act_copy_back <= 1'b1;
            if (sps_valid[!act_sps_entry] && (sps_ctx[!act_sps_entry] == act_ctx) &&
                (sps_id[!act_sps_entry] == act_sps_id)) begin
              sps_valid[!act_sps_entry] <= 1'b0;
            end
          end
          act_state <= ACT_DONE;
        end
        default: begin
          act_state <= ACT_IDLE;
        end
      endcase
      if (act_copy_back && !wr_busy && !wr_start) begin
        act_copy_back <= 1'b0;
      end

      // Context clear
      if (clear_req) begin
        sps_stored[clear_ctx]   <= '0;
        pps_stored[clear_ctx]   <= '0;
        active_valid[clear_ctx] <= 1'b0;
        pend_valid[clear_ctx]   <= 1'b0;
        for (int e = 0; e < ENTRIES; e++) begin
          if (sps_ctx[e] == clear_ctx) begin
            sps_valid[e] <= 1'b0;
          end
          if (pps_ctx[e] == clear_ctx) begin
            pps_valid[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_start) begin
      gather <= '0;
    end else if (offset_wr) begin
      if (gather_dirty && (offset_index[7:3] != gather_word)) begin
        gather <= '0;
      end
      gather[offset_index[2:0]] <= offset_value;
    end
  end

  // Activation result
  assign act_done = (act_state == ACT_DONE);
  assign act_fail = act_done && !act_good;
  assign act_unsupported = act_fail && act_unsup;
  assign act_pps = pps_fields[act_pps_entry];
  assign act_seq = sps_seq[act_sps_entry];

  // Loader: every earlier write of the context has its response first
  addr_t ibuf_base;
  assign ibuf_base = ctxtab.entry[act_ctx].ibuf_base;
  assign ld_start_pps = (act_state == ACT_PPS) && !pps_hit && pps_stored[act_ctx][act_pps_id];
  assign ld_start = (ld_state == LD_IDLE) && !act_copy_back && !act_loaded && !act_fenced && (ld_start_pps ||
      ((act_state == ACT_SPS) && !sps_hit && (act_need_alt || sps_stored[act_ctx][act_sps_id])));

  // A fenced load issues no further read, but a read already offered stays until it is taken
  assign ps_rd.req_valid = (ld_state == LD_RUN) && (ld_req_count != (ld_pps ? 5'(PPS_BURSTS) : 5'(SPS_BURSTS))) &&
      (!act_fenced || ld_held);
  assign ld_last = (ld_state == LD_RUN) && ps_rd.rsp_valid && ps_rd.rsp_last &&
      (ld_rsp_word == 6'd63 || (ld_pps && ld_rsp_word == 6'd9));
  assign ps_rd.req_addr = ld_base + addr_t'({ps_burst_word(ld_req_count), 5'b00000});
  assign ps_rd.req_ctx = act_ctx;
  assign ps_rd.req_job = act_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_state <= LD_IDLE;
      ld_req_count <= '0;
      ld_rsp_count <= '0;
      ld_rsp_word <= '0;
      ld_pps <= 1'b0;
      ld_entry <= 1'b0;
      ld_held <= 1'b0;
    end else begin
      ld_held <= ps_rd.req_valid && !ps_rd.req_ready;

      case (ld_state)
        LD_IDLE: begin
          if (ld_start) begin
            ld_pps   <= ld_start_pps;
            ld_entry <= ld_start_pps ? !cur_pps : !cur_sps;
            if (ld_start_pps) begin
              ld_base <= ibuf_base + addr_t'(IBUF_PPS_OFFSET) + addr_t'({act_pps_id, 9'd0});
            end else if (act_need_alt) begin
              ld_base <= ibuf_base + addr_t'(IBUF_PENDING_SPS_OFFSET);
            end else begin
              ld_base <= ibuf_base + addr_t'(IBUF_SPS_OFFSET) + addr_t'({act_sps_id, 11'd0});
            end
            ld_state <= LD_WAIT;
          end
        end
        LD_WAIT: begin
          ld_req_count <= '0;
          ld_rsp_count <= '0;
          ld_rsp_word  <= '0;
          if (act_fenced) begin
            ld_state <= LD_IDLE;
          end else if (wr_drained) begin
            ld_state <= LD_RUN;
          end
        end
        default: begin
          if (ps_rd.req_valid && ps_rd.req_ready) begin
            ld_req_count <= ld_req_count + 5'd1;
          end
          if (ps_rd.rsp_valid) begin
            ld_rsp_word <= (ld_rsp_word == 6'd9) ? 6'(SPS_WORD_OFFSETS) : ld_rsp_word + 6'd1;
          end
          if (ps_rd.rsp_valid && ps_rd.rsp_last) begin
            ld_rsp_count <= ld_rsp_count + 5'd1;
          end

          // A fenced load ends once every read it issued has returned, and marks nothing valid
          if (ld_last || (act_fenced && !ps_rd.req_valid && (ld_rsp_count == ld_req_count))) begin
            ld_state <= LD_IDLE;
          end
        end
      endcase
    end
  end

  // Writer
  logic wr_start_copy;
  addr_t wr_dest;
  assign wr_start = commit && (build_is_pps || !commit_same);
  assign wr_start_copy = act_copy_back;

  // Work of the fenced context: a record write, a copy back to come or a load
  assign fence_busy = (wr_busy && (wr_busy_ctx == fence_ctx)) || (act_copy_back && (act_ctx == fence_ctx)) ||
      ((ld_state != LD_IDLE) && (act_ctx == fence_ctx));

  always_comb begin
    addr_t base;
    base = ctxtab.entry[commit_ctx].ibuf_base;
    if (build_is_pps) begin
      wr_dest = base + addr_t'(IBUF_PPS_OFFSET) + addr_t'({commit_id, 9'd0});
    end else if (commit_pending) begin
      wr_dest = base + addr_t'(IBUF_PENDING_SPS_OFFSET);
    end else begin
      wr_dest = base + addr_t'(IBUF_SPS_OFFSET) + addr_t'({commit_id[4:0], 11'd0});
    end
  end

  // A commit goes ahead of the copy back of an active SPS
  ntv_nal_store_wr #(
      .WORD_W(WORD_W)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .ps_wr(ps_wr),
      .start(wr_start || wr_start_copy),
      .start_pps(wr_start && build_is_pps),
      .start_entry(wr_start ? build_entry : act_sps_entry),
      .start_base(wr_start ? wr_dest : ctxtab.entry[act_ctx].ibuf_base + addr_t'(IBUF_SPS_OFFSET) +
                  addr_t'({act_sps_id, 11'd0})),
      .start_ctx(wr_start ? commit_ctx : act_ctx),
      .start_job(wr_start ? commit_job : act_job),
      .busy(wr_busy),
      .busy_ctx(wr_busy_ctx),
      .drained(wr_drained),
      .fence(fence),
      .fence_ctx(fence_ctx),
      .entry(wr_entry),
      .entry_pps(pps_fields[wr_entry]),
      .entry_pps_lists(pps_lists[wr_entry]),
      .entry_seq(sps_seq[wr_entry]),
      .entry_extra(sps_extra[wr_entry]),
      .entry_sps_lists(sps_lists[wr_entry]),
      .ram_blocked(poc_offset_req || (ram_wr_en && (ram_wr_addr[5] == wr_entry))),
      .ram_read(wr_ram_read),
      .ram_word(wr_ram_word),
      .ram_rd_data(ram_rd_data)
  );

endmodule
