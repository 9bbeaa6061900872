// ntv_mbsyn port assertions
module ntv_mbsyn_check
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recw_ready,
    input logic bits_ready,
    input logic wr_valid,
    input logic wr_ready,
    input addr_t wr_addr,
    input ctx_t wr_ctx,
    input beat_t wr_data,
    input strb_t wr_strb,
    input logic wr_last,
    input logic picq_valid,
    input logic picq_ready,
    input picq_entry_t picq_entry,
    input logic res_valid,
    input logic res_ready,
    input slice_result_t res_result,
    input logic rst_req,
    input ctx_t rst_ctx,
    input logic rst_done,
    input logic decoder_busy,
    input ctx_t slice_ctx,
    input logic cabac_init_valid,
    input logic cabac_init_ready,
    input logic cabac_req_valid,
    input logic cabac_req_ready,
    input logic cabac_cancel,
    input logic [63:0] cabac_req_fields,
    input logic [31:0] cabac_init_fields,
    input logic slice_record_end,
    input logic bit_reader_start
);

  // No port takes a transfer in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !recw_ready && !bits_ready);

  // Write requests hold until taken, and both beats of a burst follow each other
  a_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_data
  ) && $stable(
      wr_strb
  ) && $stable(
      wr_last
  ));

  a_write_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && wr_ready && !wr_last |=> wr_valid && wr_last && $stable(
      wr_addr
  ));

  a_write_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (wr_addr[5:0] == '0));

  // Picture queue entries and slice outcomes hold until taken, except across a fence
  a_picq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || rst_req)
    picq_valid && !picq_ready |=> picq_valid && $stable(
      picq_entry
  ));

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n || rst_req)
    res_valid && !res_ready |=> res_valid && $stable(
      res_result
  ));

  // The fence is acknowledged only while it is requested
  a_done_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_done |-> rst_req);

  // Once mbsyn_done has risen, nothing of the fenced context is offered or decoded while the fence is
  // held, and no slice outcome of it follows in the cycle after the fence
  logic fence_done_seen;
  logic fence_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n || !rst_req) begin
      fence_done_seen <= 1'b0;
    end else if (rst_done) begin
      fence_done_seen <= 1'b1;
    end
  end

  assign fence_quiet = rst_done || (rst_req && fence_done_seen);

  a_fence_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_quiet |-> !(wr_valid && (wr_ctx == rst_ctx)) && !(picq_valid && (picq_entry.ctx == rst_ctx)) &&
    !(res_valid && (res_result.ctx == rst_ctx)) && !(decoder_busy && (slice_ctx == rst_ctx)));

  a_fence_no_late_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    fence_quiet |=> !(res_valid && (res_result.ctx == $past(
      rst_ctx
  ))));

  // Every slice record that ends at the intake, taken or dropped by a fence, starts the bit reader.
  // The front end sends the slice's data either way, and only a started reader takes it.
  a_slice_data_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    slice_record_end |-> ##[0:1] bit_reader_start);

  // A CABAC init or request is held with its fields until it is taken. Only cancel withdraws
  // one, in the cycle after the cancel, because the engine takes nothing while cancel is high.
  a_cabac_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || rst_req)
    cabac_req_valid && !cabac_req_ready && !cabac_cancel |=> cabac_req_valid && $stable(
      cabac_req_fields
  ));

  a_cabac_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n || rst_req)
    cabac_init_valid && !cabac_init_ready && !cabac_cancel |=> cabac_init_valid && $stable(
      cabac_init_fields
  ));

  a_cabac_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(cabac_init_valid && cabac_req_valid));

endmodule

bind ntv_mbsyn ntv_mbsyn_check u_mbsyn_check (
    .clk(clk),
    .rst_n(rst_n),
    .recw_ready(recw.ready),
    .bits_ready(bits.ready),
    .wr_valid(rec_wr.req_valid),
    .wr_ready(rec_wr.req_ready),
    .wr_addr(rec_wr.req_addr),
    .wr_ctx(rec_wr.req_ctx),
    .wr_data(rec_wr.req_data),
    .wr_strb(rec_wr.req_strb),
    .wr_last(rec_wr.req_last),
    .picq_valid(picq.valid),
    .picq_ready(picq.ready),
    .picq_entry(picq.entry),
    .res_valid(slice_res.valid),
    .res_ready(slice_res.ready),
    .res_result(slice_res.result),
    .rst_req(ctxrst.req),
    .rst_ctx(ctxrst.ctx),
    .rst_done(ctxrst.mbsyn_done),
    .decoder_busy(decoder_busy),
    .slice_ctx(slice_ctx),
    .cabac_init_valid(cabac.init_valid),
    .cabac_init_ready(cabac.init_ready),
    .cabac_req_valid(cabac.req_valid),
    .cabac_req_ready(cabac.req_ready),
    .cabac_cancel(cabac.cancel),
    .cabac_req_fields(64'({
      cabac.req_op,
      cabac.req_ctx0,
      cabac.req_ctx1_if0,
      cabac.req_ctx1_if1,
      cabac.req_two_if0,
      cabac.req_two_if1,
      cabac.req_count,
      cabac.req_block_cat,
      cabac.req_max_coef,
      cabac.req_field && (cabac.req_op == CABAC_RESIDUAL)
    })),
    .cabac_init_fields(32'({
      cabac.init_slice_type, cabac.init_idc, cabac.init_qp, cabac.init_engine_only
    })),
    .slice_record_end(recw.valid && recw.ready && recw.last && (word_kind == REC_SLICE)),
    .bit_reader_start(rd_start || drain_start)
);
