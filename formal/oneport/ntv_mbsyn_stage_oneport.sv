// One-port rule of the ntv_mbsyn staging banks
module ntv_mbsyn_stage_oneport
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic commit_bank,
    input logic [STAGE_WORD_W-1:0] commit_words,
    input logic [STAGE_BANKS-1:0] bank_busy,
    input logic stage_we,
    input logic [STAGE_ADDR_W-1:0] stage_addr,
    input logic [STAGE_BANKS-1:0] bank_wr,
    input logic read_en,
    input logic read_bank
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Writer rules of ntv_mbsyn_mbctl, asserted in ntv_mbsyn_stage_check
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (rst_n && commit) begin
      assume (!bank_busy[commit_bank]);
      assume ((commit_words != '0) &&
              (commit_words <= STAGE_WORD_W'(1 + MB_MVD_WORDS + MB_MAX_COEFS / COEF_PAIRS_PER_WORD)));
    end
    if (rst_n && stage_we) begin
      assume (!bank_busy[stage_addr[STAGE_ADDR_W-1]]);
    end
  end

  // Each bank
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert (!(bank_wr[0] && read_en && !read_bank));
      assert (!(bank_wr[1] && read_en && read_bank));
    end
  end

endmodule

bind ntv_mbsyn_stage ntv_mbsyn_stage_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .commit(commit),
    .commit_bank(commit_bank),
    .commit_words(commit_words),
    .bank_busy(bank_busy),
    .stage_we(stage_we),
    .stage_addr(stage_addr),
    .bank_wr(bank_wr),
    .read_en(read_en),
    .read_bank(head.bank)
);
