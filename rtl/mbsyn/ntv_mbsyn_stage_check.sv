// Record staging assertions
module ntv_mbsyn_stage_check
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
    input logic read_en,
    input logic read_bank,
    input logic out_valid,
    input logic out_ready
);

  // A record is committed only into a free bank, with at least its header
  a_commit_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !bank_busy[commit_bank]);

  a_commit_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> (commit_words != '0) &&
    (commit_words <= STAGE_WORD_W'(1 + MB_MVD_WORDS + MB_MAX_COEFS / COEF_PAIRS_PER_WORD)));

  // Staging writes never touch a bank waiting for copy-out
  a_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_we |-> !bank_busy[stage_addr[STAGE_ADDR_W-1]]);

  // The copy-out reads only a busy bank, so it never meets a staging write on a bank's one port
  a_read_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> bank_busy[read_bank]);

  // Copy-out words hold until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

endmodule

bind ntv_mbsyn_stage ntv_mbsyn_stage_check u_stage_check (
    .clk(clk),
    .rst_n(rst_n),
    .commit(commit),
    .commit_bank(commit_bank),
    .commit_words(commit_words),
    .bank_busy(bank_busy),
    .stage_we(stage_we),
    .stage_addr(stage_addr),
    .read_en(read_en),
    .read_bank(head.bank),
    .out_valid(out_valid),
    .out_ready(out_ready)
);
