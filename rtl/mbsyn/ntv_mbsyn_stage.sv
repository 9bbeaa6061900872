// Record staging and copy-out
module ntv_mbsyn_stage
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Staging writes
    input logic stage_we,
    input logic [STAGE_ADDR_W-1:0] stage_addr,
    input beat_t stage_data,

    // Commit of a staged record
    input logic commit,
    input logic commit_bank,
    input logic [STAGE_WORD_W-1:0] commit_words,
    input ctx_t commit_ctx,
    input job_t commit_job,
    output logic [STAGE_BANKS-1:0] bank_busy,
    output logic empty,

    // Record words in ring order
    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_data,
    output ctx_t  out_ctx,
    output job_t  out_job
);

  typedef struct packed {
    logic bank;
    logic [STAGE_WORD_W-1:0] words;
    ctx_t ctx;
    job_t job;
  } commit_t;

  localparam int unsigned COMMIT_W = $bits(commit_t);

  // Committed records in order
  commit_t commit_entry;
  commit_t head;
  logic head_valid;
  logic head_pop;
  logic queue_ready;
  logic [1:0] queue_count;

  assign commit_entry = '{
          bank: commit_bank,
          words: commit_words,
          ctx: commit_ctx,
          job: commit_job
      };

  ntv_fifo #(
      .WIDTH(COMMIT_W),
      .DEPTH(STAGE_BANKS)
  ) u_commit_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(commit),
      .in_ready(queue_ready),
      .in_data(commit_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(queue_count)
  );

  // Read the head record word by word
  logic [STAGE_WORD_W-1:0] read_index;
  logic read_en;
  logic [STAGE_ADDR_W-1:0] read_addr;
  beat_t read_data;
  logic advance;

  assign advance   = !out_valid || out_ready;
  assign read_en   = head_valid && advance;
  assign read_addr = {head.bank, read_index};
  assign head_pop  = read_en && (read_index == head.words - STAGE_WORD_W'(1));

  ntv_ram_1r1w #(
      .WIDTH($bits(beat_t)),
      .DEPTH(STAGE_BANKS * STAGE_WORDS)
  ) u_ram (
      .clk(clk),
      .wr_en(stage_we),
      .wr_addr(stage_addr),
      .wr_data(stage_data),
      .rd_en(read_en),
      .rd_addr(read_addr),
      .rd_data(read_data)
  );

  assign out_data = read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      out_valid <= 1'b0;
      out_ctx <= '0;
      out_job <= '0;
      bank_busy <= '0;
    end else begin
      if (read_en) begin
        out_valid <= 1'b1;
        out_ctx <= head.ctx;
        out_job <= head.job;
        read_index <= head_pop ? '0 : (read_index + STAGE_WORD_W'(1));
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end

      // A bank is busy from its commit until its last word is read
      for (int index = 0; index < STAGE_BANKS; index++) begin
        if (commit && (commit_bank == 1'(index))) begin
          bank_busy[index] <= 1'b1;
        end else if (head_pop && (head.bank == 1'(index))) begin
          bank_busy[index] <= 1'b0;
        end
      end
    end
  end

  assign empty = !head_valid && !out_valid;

  // Commits never meet a full queue, because each bank holds one record
  logic unused;
  assign unused = queue_ready ^ (^queue_count);

endmodule
