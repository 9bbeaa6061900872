// NAL parser
module ntv_nal
  import ntv_pkg::*;
  import ntv_nal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_stream_if.sink stream,
    ntv_mem_rd_if.client ps_rd,
    ntv_mem_wr_if.client ps_wr,
    ntv_ctxtab_if.user ctxtab,
    ntv_fe_evt_if.nal evt,
    ntv_bits_if.source bits,
    ntv_ctxrst_if.nal ctxrst
);

  // Scanner to bit reader
  logic item_valid;
  logic item_ready;
  rbsp_item_t item;
  logic skip_req;
  logic [1:0] skip_seq;

  ntv_nal_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .stream(stream),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item(item),
      .skip_req(skip_req),
      .skip_seq(skip_seq)
  );

  // Bit reader
  logic job_valid;
  rbsp_item_t job_item;
  logic job_ready;
  logic nal_active;
  logic nal_next;
  rd_op_e rd_op;
  logic [5:0] rd_bits;
  logic rd_ok;
  logic rd_err;
  logic [31:0] rd_value;
  logic more_known;
  logic more_data;
  logic data_mode;
  logic data_done;
  ntv_bits_if data_bits ();

  ntv_nal_bitrd u_bitrd (
      .clk(clk),
      .rst_n(rst_n),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item(item),
      .skip_req(skip_req),
      .skip_seq(skip_seq),
      .job_valid(job_valid),
      .job_item(job_item),
      .job_ready(job_ready),
      .nal_active(nal_active),
      .nal_next(nal_next),
      .rd_op(rd_op),
      .rd_bits(rd_bits),
      .rd_ok(rd_ok),
      .rd_err(rd_err),
      .rd_value(rd_value),
      .more_known(more_known),
      .more_data(more_data),
      .data_mode(data_mode),
      .data_done(data_done),
      .bits(data_bits.source)
  );

  // Parameter set parser
  logic ps_start;
  logic ps_done;
  rd_op_e ps_rd_op;
  logic [5:0] ps_rd_bits;
  logic build_start;
  logic build_pps;
  logic list_wr;
  logic [2:0] list_index;
  logic [5:0] list_pos;
  logic [7:0] list_value;
  logic list_fill;
  logic [1:0] list_fill_src;
  logic offset_wr;
  logic [7:0] offset_index;
  logic signed [31:0] offset_value;
  logic ps_commit;
  logic commit;
  ctx_t commit_ctx;
  job_t commit_job;
  logic [7:0] commit_id;
  seq_info_t commit_seq;
  sps_extra_t commit_extra;
  pps_fields_t commit_pps;
  logic commit_busy;

  logic [7:0] header;
  ctx_t clear_ctx;
  // Top state
  typedef enum logic [2:0] {
    T_IDLE,
    T_HEADER,
    T_PS_WAIT,
    T_PS,
    T_SLICE,
    T_NEXT,
    T_JOB
  } state_e;

  state_e state;
  job_desc_t cur_job;
  logic job_open;
  logic dropping;
  logic job_evt_drop;
  logic [4:0] nal_type;

  ntv_nal_ps u_ps (
      .clk(clk),
      .rst_n(rst_n),
      .start(ps_start),
      .start_pps(nal_type == NAL_PPS),
      .start_ctx(cur_job.ctx),
      .start_job(cur_job.job),
      .done(ps_done),
      .rd_op(ps_rd_op),
      .rd_bits(ps_rd_bits),
      .rd_ok(rd_ok),
      .rd_err(rd_err),
      .rd_value(rd_value),
      .more_known(more_known),
      .more_data(more_data),
      .build_start(build_start),
      .build_pps(build_pps),
      .list_wr(list_wr),
      .list_index(list_index),
      .list_pos(list_pos),
      .list_value(list_value),
      .list_fill(list_fill),
      .list_fill_src(list_fill_src),
      .offset_wr(offset_wr),
      .offset_index(offset_index),
      .offset_value(offset_value),
      .commit(ps_commit),
      .commit_ctx(commit_ctx),
      .commit_job(commit_job),
      .commit_id(commit_id),
      .commit_seq(commit_seq),
      .commit_extra(commit_extra),
      .commit_pps(commit_pps)
  );

  // Commits of a context being reset are dropped
  logic fence_here;
  assign commit = ps_commit && !dropping && !fence_here;

  // Slice header parser
  logic slice_start;
  logic slice_done;
  rd_op_e slice_rd_op;
  logic [5:0] slice_rd_bits;
  logic act_req;
  ctx_t act_ctx;
  job_t act_job;
  logic [7:0] act_pps_id;
  logic act_idr;
  logic act_done;
  logic act_fail;
  logic act_unsupported;
  pps_fields_t act_pps;
  seq_info_t act_seq;
  list_set_t act_lists;
  logic slice_evt_valid;
  logic slice_evt_ready;
  slice_ctl_t slice_evt;
  slice_rec_t slice_rec;
  logic slice_bad;
  logic slice_word_valid;
  logic slice_word_ready;
  logic [5:0] slice_word_index;
  logic [255:0] slice_word_data;

  ntv_nal_slice u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .start(slice_start),
      .start_ref_idc(header[6:5]),
      .start_type(header[4:0]),
      .start_ctx(cur_job.ctx),
      .start_job(cur_job.job),
      .done(slice_done),
      .rd_op(slice_rd_op),
      .rd_bits(slice_rd_bits),
      .rd_ok(rd_ok),
      .rd_err(rd_err),
      .rd_value(rd_value),
      .act_req(act_req),
      .act_ctx(act_ctx),
      .act_job(act_job),
      .act_pps_id(act_pps_id),
      .act_idr(act_idr),
      .act_done(act_done),
      .act_fail(act_fail),
      .act_unsupported(act_unsupported),
      .act_pps(act_pps),
      .act_seq(act_seq),
      .act_lists(act_lists),
      .evt_valid(slice_evt_valid),
      .evt_ready(slice_evt_ready),
      .evt_slice(slice_evt),
      .evt_rec(slice_rec),
      .evt_bad(slice_bad),
      .verdict_valid(evt.verdict_valid),
      .verdict_accept(evt.verdict_accept),
      .word_valid(slice_word_valid),
      .word_ready(slice_word_ready),
      .word_index(slice_word_index),
      .word_data(slice_word_data),
      .data_mode(data_mode),
      .data_done(data_done)
  );

  // Parameter set store
  logic clear_req;
  logic store_fence_busy;

  ntv_mem_rd_if store_rd ();

  ntv_nal_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .ps_rd(store_rd.client),
      .ps_wr(ps_wr),
      .ctxtab(ctxtab),
      .build_start(build_start),
      .build_pps(build_pps),
      .list_wr(list_wr),
      .list_index(list_index),
      .list_pos(list_pos),
      .list_value(list_value),
      .list_fill(list_fill),
      .list_fill_src(list_fill_src),
      .offset_wr(offset_wr),
      .offset_index(offset_index),
      .offset_value(offset_value),
      .commit(commit),
      .commit_ctx(commit_ctx),
      .commit_job(commit_job),
      .commit_id(commit_id),
      .commit_seq(commit_seq),
      .commit_extra(commit_extra),
      .commit_pps(commit_pps),
      .commit_busy(commit_busy),
      .act_req(act_req),
      .act_ctx(act_ctx),
      .act_job(act_job),
      .act_pps_id(act_pps_id),
      .act_idr(act_idr),
      .act_done(act_done),
      .act_fail(act_fail),
      .act_unsupported(act_unsupported),
      .act_pps(act_pps),
      .act_seq(act_seq),
      .act_lists(act_lists),
      .clear_req(clear_req),
      .clear_ctx(clear_ctx),
      .fence(ctxrst.req),
      .fence_ctx(ctxrst.ctx),
      .fence_busy(store_fence_busy),
      .poc_offset_req(evt.poc_offset_req),
      .poc_offset_index(evt.poc_offset_index),
      .poc_offset(evt.poc_offset)
  );

  // Slice header lookahead over the DECODE buffer
  logic  ahead_start;
  logic  ahead_flush;
  logic  ahead_fence_busy;
  logic  ahead_rd_valid;
  logic  ahead_rd_ready;
  addr_t ahead_rd_addr;
  ctx_t  ahead_rd_ctx;
  job_t  ahead_rd_job;
  logic  ahead_rsp_valid;
  logic  head_valid;
  logic  head_ready;
  head_t head;

  ntv_nal_ahead u_ahead (
      .clk(clk),
      .rst_n(rst_n),
      .start(ahead_start),
      .start_addr(job_item.job.addr),
      .start_length(job_item.job.length),
      .start_ctx(job_item.job.ctx),
      .start_job(job_item.job.job),
      .flush(ahead_flush),
      .fence_ctx(ctxrst.ctx),
      .fence_busy(ahead_fence_busy),
      .rd_req_valid(ahead_rd_valid),
      .rd_req_ready(ahead_rd_ready),
      .rd_req_addr(ahead_rd_addr),
      .rd_req_ctx(ahead_rd_ctx),
      .rd_req_job(ahead_rd_job),
      .rd_rsp_valid(ahead_rsp_valid),
      .rd_rsp_data(ps_rd.rsp_data),
      .head_valid(head_valid),
      .head_ready(head_ready),
      .head(head)
  );

  logic peek_valid;
  logic peek_end_valid;
  mb_addr_t peek_end_mb;
  logic slice_taken;

  ntv_nal_peek u_peek (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ahead_flush),
      .head_valid(head_valid),
      .head_ready(head_ready),
      .head(head),
      .slice_begin(slice_start),
      .fields_ready(slice_evt_valid),
      .cur_idr(slice_evt.idr),
      .cur_pps_id(slice_evt.pps_id),
      .cur_frame_num(slice_evt.frame_num),
      .cur_field_pic(slice_evt.field_pic),
      .cur_bottom(slice_evt.bottom_field),
      .cur_first_mb(slice_rec.first_mb),
      .log2_max_frame_num(slice_evt.seq.log2_max_frame_num),
      .frame_mbs_only(slice_evt.seq.frame_mbs_only),
      .mbaff(slice_evt.seq.mbaff),
      .result_valid(peek_valid),
      .end_mb_valid(peek_end_valid),
      .end_mb(peek_end_mb),
      .result_taken(slice_taken)
  );

  // Parameter set reads have priority; a request that waits keeps its client
  localparam int unsigned ORDER_DEPTH = 32;
  logic order_in_ready;
  logic order_out_valid;
  logic order_to_ahead;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic hold_valid;
  logic hold_ahead;
  logic pick_ahead;

  assign pick_ahead = hold_valid ? hold_ahead : !store_rd.req_valid;
  assign ps_rd.req_valid = order_in_ready && (pick_ahead ? ahead_rd_valid : store_rd.req_valid);
  assign ps_rd.req_addr = pick_ahead ? ahead_rd_addr : store_rd.req_addr;
  assign ps_rd.req_ctx = pick_ahead ? ahead_rd_ctx : store_rd.req_ctx;
  assign ps_rd.req_job = pick_ahead ? ahead_rd_job : store_rd.req_job;
  assign ahead_rd_ready = order_in_ready && pick_ahead && ps_rd.req_ready;
  assign store_rd.req_ready = order_in_ready && !pick_ahead && ps_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_ahead <= 1'b0;
    end else begin
      hold_valid <= ps_rd.req_valid && !ps_rd.req_ready;
      hold_ahead <= pick_ahead;
    end
  end

  // Response beats go back in request order
  ntv_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ps_rd.req_valid && ps_rd.req_ready),
      .in_ready(order_in_ready),
      .in_data(pick_ahead),
      .out_valid(order_out_valid),
      .out_ready(ps_rd.rsp_valid && ps_rd.rsp_last),
      .out_data(order_to_ahead),
      .count(order_count)
  );

  assign ahead_rsp_valid = ps_rd.rsp_valid && order_to_ahead;
  assign store_rd.rsp_valid = ps_rd.rsp_valid && !order_to_ahead;
  assign store_rd.rsp_data = ps_rd.rsp_data;
  assign store_rd.rsp_last = ps_rd.rsp_last;
  assign store_rd.rsp_err = ps_rd.rsp_err;

  // Field reads go to whichever parser owns the NAL
  always_comb begin
    case (state)
      T_HEADER: begin
        rd_op   = RD_U;
        rd_bits = 6'd8;
      end
      T_PS: begin
        rd_op   = ps_rd_op;
        rd_bits = ps_rd_bits;
      end
      T_SLICE: begin
        rd_op   = slice_rd_op;
        rd_bits = slice_rd_bits;
      end
      default: begin
        rd_op   = RD_NONE;
        rd_bits = 6'd1;
      end
    endcase
  end

  // NAL dispatch
  logic header_ok;
  assign header = rd_value[7:0];
  assign header_ok = (state == T_HEADER) && rd_ok;
  assign ps_start = (state == T_PS_WAIT) && !commit_busy;
  assign slice_start = header_ok && !dropping && !header[7] &&
      ((header[4:0] == NAL_SLICE) || (header[4:0] == NAL_IDR));
  assign nal_next = (state == T_NEXT);

  // Job events. A job ends only after its parameter set writer has issued every burst, so that
  // every transaction of the job is counted before the job can retire.
  logic job_evt;
  logic job_end_wait;
  assign job_evt = (state == T_JOB);
  assign job_end_wait = job_evt && (job_item.kind == ITEM_JOB_END) && commit_busy;

  always_comb begin
    evt.valid = 1'b0;
    evt.kind = FE_EVT_SLICE;
    evt.job = cur_job;
    evt.slice = slice_evt;
    evt.slice_rec = slice_rec;
    evt.slice_rec.end_mb_valid = peek_end_valid;
    evt.slice_rec.end_mb = peek_end_mb;
    evt.bad = slice_bad;
    if (job_evt) begin
      evt.valid = !job_evt_drop && !job_end_wait;
      evt.kind  = (job_item.kind == ITEM_JOB) ? FE_EVT_JOB_START : FE_EVT_JOB_END;
      evt.job   = (job_item.kind == ITEM_JOB) ? job_item.job : cur_job;
      evt.bad   = 1'b0;
    end else begin
      // A slice event waits until the next slice header is known
      evt.valid = slice_evt_valid && peek_valid;
    end
  end

  // The end of a job dropped by a context reset is not reported
  assign slice_evt_ready = evt.ready && peek_valid;
  assign slice_taken = slice_evt_valid && slice_evt_ready;
  assign job_ready = job_evt && !job_end_wait && (evt.ready || job_evt_drop);
  assign evt.word_valid = slice_word_valid;
  assign evt.word_index = slice_word_index;
  assign evt.word_data = slice_word_data;
  assign slice_word_ready = evt.word_ready;

  // Job items carry no data bytes
  logic unused;
  assign unused = ^{job_item.count, job_item.bytes, job_item.nal_end, job_item.nal_seq, order_out_valid,
                    order_count, ps_rd.rsp_last, ps_rd.rsp_err};

  // Slice data to the macroblock decoder
  assign bits.valid = data_bits.valid;
  assign bits.data = data_bits.data;
  assign bits.count = data_bits.count;
  assign bits.first = data_bits.first;
  assign bits.phase = data_bits.phase;
  assign bits.last = data_bits.last;
  assign data_bits.ready = bits.ready;

  // Context reset fence
  assign fence_here = ctxrst.req && job_open && (cur_job.ctx == ctxrst.ctx);
  logic open_close_taken;
  assign open_close_taken = job_evt && job_valid && (job_item.kind == ITEM_JOB) &&
      ((job_item.job.kind == JOB_OPEN) || (job_item.job.kind == JOB_CLOSE)) && evt.ready;
  assign clear_req = (ctxrst.req && (!fence_here || dropping)) || open_close_taken;

  // ntv_dpb takes an OPEN or CLOSE of another context during a fence, so its clear goes first. The
  // fence clear repeats every cycle and loses only that one.
  assign clear_ctx = open_close_taken ? job_item.job.ctx : ctxrst.ctx;

  // The lookahead restarts with every job and stops at a fence of its context
  assign ahead_flush = job_ready || fence_here;
  assign ahead_start = job_ready && (job_item.kind == ITEM_JOB) && (job_item.job.kind == JOB_DECODE) &&
      (job_item.job.length != '0);

  // Jobs of each context from their stream item to their end
  localparam int unsigned HELD_W = 4;
  logic [NUM_CTX-1:0][HELD_W-1:0] jobs_held;
  logic job_in;
  logic job_out;
  assign job_in  = stream.valid && stream.ready && stream.is_job;
  assign job_out = job_ready && (job_item.kind == ITEM_JOB_END);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_held <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        jobs_held[c] <= jobs_held[c] + HELD_W'(job_in && (stream.job.ctx == ctx_t'(c))) -
            HELD_W'(job_out && (cur_job.ctx == ctx_t'(c)));
      end
    end
  end

  // Done once nothing of the context is left: no job item or job, no lookahead read, no record write
  // or load, and its parameter set state cleared in this cycle
  logic fence_idle;
  assign fence_idle = (jobs_held[ctxrst.ctx] == '0) &&
      !(stream.valid && stream.is_job && (stream.job.ctx == ctxrst.ctx)) && !ahead_fence_busy &&
      !store_fence_busy && clear_req && (clear_ctx == ctxrst.ctx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctxrst.nal_done <= 1'b0;
    end else begin
      ctxrst.nal_done <= ctxrst.req && fence_idle;
    end
  end

  // Top sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_IDLE;
      job_open <= 1'b0;
      dropping <= 1'b0;
      job_evt_drop <= 1'b0;
      cur_job <= '0;
      nal_type <= '0;
    end else begin
      if (fence_here) begin
        dropping <= 1'b1;
      end
      case (state)
        T_IDLE: begin
          if (nal_active) begin
            state <= T_HEADER;
          end else if (job_valid) begin
            job_evt_drop <= (job_item.kind == ITEM_JOB_END) && (dropping || fence_here);
            state <= T_JOB;
          end
        end
        T_HEADER: begin
          if (rd_err) begin
            state <= T_NEXT;
          end else if (rd_ok) begin
            nal_type <= header[4:0];
            if (dropping || header[7]) begin
              state <= T_NEXT;
            end else if ((header[4:0] == NAL_SPS) || (header[4:0] == NAL_PPS)) begin
              state <= T_PS_WAIT;
            end else if (slice_start) begin
              state <= T_SLICE;
            end else begin
              state <= T_NEXT;
            end
          end
        end
        T_PS_WAIT: begin
          if (!commit_busy) begin
            state <= T_PS;
          end
        end
        T_PS: begin
          if (ps_done) begin
            state <= T_NEXT;
          end
        end
        T_SLICE: begin
          if (slice_done) begin
            state <= T_NEXT;
          end
        end
        T_NEXT: begin
          state <= T_IDLE;
        end
        default: begin
          if (job_ready) begin
            state <= T_IDLE;
            if (job_item.kind == ITEM_JOB) begin
              cur_job  <= job_item.job;
              job_open <= 1'b1;
              dropping <= 1'b0;
            end else begin
              job_open <= 1'b0;
            end
          end
        end
      endcase
    end
  end

endmodule
