// Parameter set writer
module ntv_nal_store_wr
  import ntv_pkg::*;
  import ntv_nal_pkg::*;
#(
    parameter int unsigned WORD_W = 256
) (
    input logic clk,
    input logic rst_n,
    ntv_mem_wr_if.client ps_wr,

    // Start of a record write
    input logic start,
    input logic start_pps,
    input logic start_entry,
    input addr_t start_base,
    input ctx_t start_ctx,
    input job_t start_job,
    output logic busy,
    output ctx_t busy_ctx,
    output logic drained,

    // Context reset fence
    input logic fence,
    input ctx_t fence_ctx,

    // Entry being written
    output logic entry,
    input pps_fields_t entry_pps,
    input list_set_t entry_pps_lists,
    input seq_info_t entry_seq,
    input sps_extra_t entry_extra,
    input list_set_t entry_sps_lists,

    // Offset table reads, held off by POC reads
    input logic ram_blocked,
    output logic ram_read,
    output logic [4:0] ram_word,
    input logic [WORD_W-1:0] ram_rd_data
);

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_PREP,
    WR_FETCH0,
    WR_BEAT0,
    WR_BEAT1
  } wr_state_e;

  wr_state_e wr_state;
  logic wr_pps;
  addr_t wr_base;
  ctx_t wr_ctx;
  job_t wr_job;
  logic [4:0] wr_burst;
  logic [5:0] wr_word;
  logic [WORD_W-1:0] wr_word0;
  logic [WORD_W-1:0] wr_word1;
  logic [5:0] wr_outstanding;
  logic read_done;
  logic start_fenced;
  logic stop;

  assign busy = (wr_state != WR_IDLE);
  assign busy_ctx = wr_ctx;

  // A record of a fenced context ends after the burst already offered to the port
  assign start_fenced = fence && (start_ctx == fence_ctx);
  assign stop = fence && (wr_ctx == fence_ctx);
  assign drained = (wr_outstanding == '0) && (wr_state == WR_IDLE);

  // Record word of a parsed entry
  function automatic logic [WORD_W-1:0] record_word(input logic is_pps, input logic [5:0] word,
                                                    input seq_info_t seq, input sps_extra_t extra,
                                                    input pps_fields_t pps, input list_set_t lists);
    if (word == 6'd0) begin
      return is_pps ? WORD_W'(pps) : WORD_W'(seq);
    end
    if (word == 6'd1) begin
      return is_pps ? '0 : WORD_W'(extra);
    end
    if (word >= 6'(PS_WORD_LISTS) && word < 6'(PS_WORD_LISTS + LIST_WORDS)) begin
      return lists[word-6'(PS_WORD_LISTS)];
    end
    return '0;
  endfunction

  assign wr_word = ps_burst_word(wr_burst);

  // Offset words of an SPS come from the RAM
  assign ram_read = !ram_blocked && !stop && !wr_pps && (wr_burst >= 5'd5) &&
      (((wr_state == WR_PREP) && !read_done) || ((wr_state == WR_FETCH0) && !read_done));
  assign ram_word = (wr_state == WR_FETCH0) ? wr_word[4:0] + 5'd1 : wr_word[4:0];

  // Burst walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= WR_IDLE;
      wr_burst <= '0;
      wr_pps <= 1'b0;
      entry <= 1'b0;
      read_done <= 1'b0;
    end else begin
      case (wr_state)
        WR_IDLE: begin
          wr_burst <= '0;
          if (start && !start_fenced) begin
            wr_pps   <= start_pps;
            entry    <= start_entry;
            wr_base  <= start_base;
            wr_ctx   <= start_ctx;
            wr_job   <= start_job;
            wr_state <= WR_PREP;
          end
        end
        WR_PREP: begin
          if (stop) begin
            read_done <= 1'b0;
            wr_state  <= WR_IDLE;
          end else if (wr_burst < 5'd5 || wr_pps) begin
            if (wr_pps) begin
              wr_word0 <= record_word(1'b1, wr_word, '0, '0, entry_pps, entry_pps_lists);
              wr_word1 <= record_word(1'b1, wr_word + 6'd1, '0, '0, entry_pps, entry_pps_lists);
            end else begin
              wr_word0 <= record_word(1'b0, wr_word, entry_seq, entry_extra, '0, entry_sps_lists);
              wr_word1 <= record_word(
                  1'b0, wr_word + 6'd1, entry_seq, entry_extra, '0, entry_sps_lists
              );
            end
            wr_state <= WR_BEAT0;
          end else if (read_done) begin
            wr_word0 <= ram_rd_data;
            read_done <= 1'b0;
            wr_state <= WR_FETCH0;
          end else if (ram_read) begin
            read_done <= 1'b1;
          end
        end
        WR_FETCH0: begin
          // The two offset words of a burst come out of the RAM one at a time
          if (stop) begin
            read_done <= 1'b0;
            wr_state  <= WR_IDLE;
          end else if (read_done) begin
            wr_word1 <= ram_rd_data;
            read_done <= 1'b0;
            wr_state <= WR_BEAT0;
          end else if (ram_read) begin
            read_done <= 1'b1;
          end
        end
        WR_BEAT0: begin
          if (ps_wr.req_ready) begin
            wr_state <= WR_BEAT1;
          end
        end
        default: begin
          if (ps_wr.req_ready) begin
            if (stop || (wr_burst == (wr_pps ? 5'(PPS_BURSTS - 1) : 5'(SPS_BURSTS - 1)))) begin
              wr_state <= WR_IDLE;
            end else begin
              wr_burst <= wr_burst + 5'd1;
              wr_state <= WR_PREP;
            end
          end
        end
      endcase
    end
  end

  assign ps_wr.req_valid = (wr_state == WR_BEAT0) || (wr_state == WR_BEAT1);
  assign ps_wr.req_addr  = wr_base + addr_t'({wr_word, 5'b00000});
  assign ps_wr.req_ctx   = wr_ctx;
  assign ps_wr.req_job   = wr_job;
  assign ps_wr.req_data  = (wr_state == WR_BEAT1) ? wr_word1 : wr_word0;
  assign ps_wr.req_strb  = '1;
  assign ps_wr.req_last  = (wr_state == WR_BEAT1);

  // Outstanding parameter set writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_outstanding <= '0;
    end else begin
      wr_outstanding <= wr_outstanding + 6'(ps_wr.req_valid && ps_wr.req_ready && ps_wr.req_last) -
          6'(ps_wr.rsp_valid);
    end
  end

endmodule
