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
  logic advance;

  assign advance  = !out_valid || out_ready;
  assign read_en  = head_valid && advance;
  assign head_pop = read_en && (read_index == head.words - STAGE_WORD_W'(1));

  // One single-port RAM per bank. Staging writes go only to a free bank and the copy-out reads
  // only a busy one, so each bank sees one access per cycle.
  logic [STAGE_BANKS-1:0] bank_en;
  logic [STAGE_BANKS-1:0] bank_wr;
  beat_t [STAGE_BANKS-1:0] bank_rd_data;
  logic out_bank;

  for (genvar index = 0; index < STAGE_BANKS; index++) begin : g_bank
    assign bank_wr[index] = stage_we && (stage_addr[STAGE_ADDR_W-1] == 1'(index));
    assign bank_en[index] = bank_wr[index] || (read_en && (head.bank == 1'(index)));

    ntv_ram_sp #(
        .WIDTH($bits(beat_t)),
        .DEPTH(STAGE_WORDS)
    ) u_ram (
        .clk(clk),
        .en(bank_en[index]),
        .wr(bank_wr[index]),
        .addr(bank_wr[index] ? stage_addr[STAGE_WORD_W-1:0] : read_index),
        .wr_data(stage_data),
        .rd_data(bank_rd_data[index])
    );
  end

  // Steer the bank that was read; its data holds until the next read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_bank <= 1'b0;
    end else if (read_en) begin
      out_bank <= head.bank;
    end
  end

  assign out_data = bank_rd_data[out_bank];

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
