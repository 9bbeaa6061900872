// Test plan covergroup of macroblock layer errors
module ntv_cov_mb_errors
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input m_state_e state,
    input logic fail,
    input logic value_bad,
    input logic overrun,
    input logic watchdog_expired,
    input logic intra_bad,
    input logic cabac_mode,
    input logic field_pic,
    input logic mbaff
);

  localparam int unsigned CAUSE_WATCHDOG = 0;
  localparam int unsigned CAUSE_RESIDUAL = 1;
  localparam int unsigned CAUSE_ENGINE = 2;
  localparam int unsigned CAUSE_CODE = 3;
  localparam int unsigned CAUSE_OVERRUN = 4;
  localparam int unsigned CAUSE_RANGE = 5;
  localparam int unsigned CAUSE_INTRA = 6;
  localparam int unsigned CAUSE_POSITION = 7;

  covergroup cg_mb_error with function sample (
      int unsigned structure, bit cabac, int unsigned cause
  );
    cp_structure: coverpoint structure {bins frame = {0}; bins field = {1}; bins mbaff = {2};}
    cp_coder: coverpoint cabac {bins cavlc = {0}; bins cabac = {1};}
    cp_cause: coverpoint cause {
      bins watchdog = {0};
      bins residual = {1};
      bins engine = {2};
      bins code = {3};
      bins overrun = {4};
      bins range = {5};
      bins intra_mode = {6};
      bins position = {7};
    }
    x_cause: cross cp_structure, cp_coder, cp_cause;
  endgroup

  cg_mb_error  mb_error = new;

  // Name the cause of this cycle; it shows one cycle before the machine enters M_ERROR
  int unsigned cycle_cause;
  int unsigned cause_q;
  int unsigned pic_structure;

  always_comb begin
    if (fail && watchdog_expired) begin
      cycle_cause = CAUSE_WATCHDOG;
    end else if (fail && (state == M_RESID)) begin
      cycle_cause = CAUSE_RESIDUAL;
    end else if (fail && cabac_mode) begin
      cycle_cause = CAUSE_ENGINE;
    end else if (fail) begin
      cycle_cause = CAUSE_CODE;
    end else if (overrun) begin
      cycle_cause = CAUSE_OVERRUN;
    end else if (value_bad) begin
      cycle_cause = CAUSE_RANGE;
    end else if (intra_bad) begin
      cycle_cause = CAUSE_INTRA;
    end else begin
      cycle_cause = CAUSE_POSITION;
    end
  end

  assign pic_structure = mbaff ? 2 : (field_pic ? 1 : 0);

  // Sample once per entry into the error state
  m_state_e state_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
      cause_q <= CAUSE_POSITION;
    end else begin
      state_q <= state;
      cause_q <= cycle_cause;
      if ((state == M_ERROR) && (state_q != M_ERROR))
        mb_error.sample(pic_structure, cabac_mode, cause_q);
    end
  end

endmodule
