// Element sequencer assertions
module ntv_mbsyn_cabac_check
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,
    input logic busy,
    input logic el_req,
    input el_kind_e el_kind,
    input el_kind_e seq_kind,
    input logic follow_taken,
    input logic ahead_taken,
    input logic coef_we,
    input logic coef_hold,
    input logic mode_pending,
    input logic rsp_valid,
    input logic residual_offered,
    input logic field,
    input logic field_q
);

  // An element chained ahead is the one the macroblock layer goes on to ask for. The P and B
  // mb_type prefixes continue as the I mb_type suffix.
  a_chain_matches_request :
  assert property (@(posedge clk) disable iff (!rst_n || cancel)
    busy && el_req && (el_kind != EL_BLOCK) |->
      (seq_kind == el_kind) ||
      ((seq_kind == EL_MB_TYPE_I) && (el_kind inside {EL_MB_TYPE_P, EL_MB_TYPE_B})));

  // Blocks and other elements never chain in the same cycle
  a_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n) !(follow_taken && ahead_taken));

  // No coefficient enters the collect buffer before the previous block has left it
  a_coef_held :
  assert property (@(posedge clk) disable iff (!rst_n) coef_hold |-> !coef_we);

  // The second mode of a pair is handed over in a cycle without a response
  a_pair_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mode_pending |-> !rsp_valid);

  // The registered field flag of a RESIDUAL request equals the flag of its macroblock
  a_field_settled :
  assert property (@(posedge clk) disable iff (!rst_n) residual_offered |-> field_q == field);

endmodule

bind ntv_mbsyn_cabac ntv_mbsyn_cabac_check u_cabac_check (
    .clk(clk),
    .rst_n(rst_n),
    .cancel(cancel),
    .busy((state == E_REQ) || (state == E_WAIT)),
    .el_req(el_req),
    .el_kind(el_kind),
    .seq_kind(pos_q.kind),
    .follow_taken(follow_taken),
    .ahead_taken(ahead_taken),
    .coef_we(coef_we),
    .coef_hold(coef_hold),
    .mode_pending(mode_pending),
    .rsp_valid(cabac.rsp_valid),
    .residual_offered(cabac.req_valid && (cabac.req_op == CABAC_RESIDUAL)),
    .field(field_pic),
    .field_q(field_q)
);
