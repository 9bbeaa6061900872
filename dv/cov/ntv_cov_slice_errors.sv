// Test plan covergroup of slice header errors
module ntv_cov_slice_errors (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic rd_err,
    input logic weights_bad,
    input logic act_done,
    input logic act_fail,
    input logic act_unsupported,
    input logic evt_valid,
    input logic evt_ready,
    input logic evt_bad
);

  localparam int unsigned CAUSE_MISSING_SET = 0;
  localparam int unsigned CAUSE_UNSUPPORTED = 1;
  localparam int unsigned CAUSE_PAST_END = 2;
  localparam int unsigned CAUSE_WEIGHTS = 3;
  localparam int unsigned CAUSE_RANGE = 4;

  // The picture structure and the coder are not known before the header is parsed
  covergroup cg_slice_error with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins missing_set = {0};
      bins unsupported = {1};
      bins past_end = {2};
      bins weights = {3};
      bins range = {4};
    }
  endgroup

  cg_slice_error slice_error = new;

  // Note what went wrong in the header, then sample when the slice is refused
  logic missing_set;
  logic unsupported;
  logic past_end;
  logic weights;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      missing_set <= 1'b0;
      unsupported <= 1'b0;
      past_end <= 1'b0;
      weights <= 1'b0;
    end else begin
      if (act_done && act_fail) begin
        missing_set <= !act_unsupported;
        unsupported <= act_unsupported;
      end
      if (rd_err) past_end <= 1'b1;
      if (weights_bad) weights <= 1'b1;
      if (evt_valid && evt_ready && evt_bad) begin
        if (missing_set) slice_error.sample(CAUSE_MISSING_SET);
        else if (unsupported) slice_error.sample(CAUSE_UNSUPPORTED);
        else if (past_end) slice_error.sample(CAUSE_PAST_END);
        else if (weights) slice_error.sample(CAUSE_WEIGHTS);
        else slice_error.sample(CAUSE_RANGE);
      end
    end
  end

endmodule
