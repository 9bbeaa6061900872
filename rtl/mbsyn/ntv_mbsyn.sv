// Macroblock syntax decoder
module ntv_mbsyn
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_recw_if.sink recw,
    ntv_bits_if.sink bits,
    ntv_cabac_if.mbsyn cabac,
    ntv_slice_res_if.mbsyn slice_res,
    ntv_mem_wr_if.client rec_wr,
    ntv_ring_if.fe ring,
    ntv_picq_if.source picq,
    ntv_ctxtab_if.user ctxtab,
    ntv_ctxrst_if.mbsyn ctxrst
);

  // Picture geometry per context
  typedef struct packed {
    logic [MB_COLS_W-1:0] width_mbs;
    logic [MB_POS_W-1:0] height_mbs;
    parity_e structure;
    logic [1:0] chroma_format;
    logic mbaff;
  } geometry_t;

  geometry_t [NUM_CTX-1:0] geometry;

  // Record intake
  rec_kind_e record_kind;
  rec_kind_e word_kind;
  slice_rec_t slice_word;
  ctx_t slice_ctx;
  job_t slice_job;
  logic slice_pending;
  logic [5:0] record_word;
  logic [1:0][MAX_REFS-1:0][1:0] ref_flags;
  // Record words carry fields for other units
  /* verilator lint_off UNUSEDSIGNAL */
  pic_rec_t recw_pic;
  slice_rec_t recw_slice;
  ref_entry_t entry_low;
  ref_entry_t entry_high;
  /* verilator lint_on UNUSEDSIGNAL */
  pic_rec_t slice_pic;
  logic word_is_pic;
  logic word_is_slice;
  logic fenced_word;
  logic intake_open;
  logic intake_take;

  // Decoder, staging and writer
  logic decoder_busy;
  logic decoder_cancel;
  logic finish;
  logic finish_bad;
  logic [16:0] finish_count;
  logic result_valid;
  slice_result_t result;
  logic stage_empty;
  logic writer_ready;
  logic [31:0] writer_offset;
  logic [NUM_CTX-1:0] ctx_idle;
  logic clear;
  logic drain_start;
  logic drain_flush;
  logic drain_busy;

  assign recw_pic = pic_rec_t'(recw.data);
  assign recw_slice = slice_rec_t'(recw.data);
  assign word_is_pic = recw.first && (recw_pic.kind == REC_PIC);
  assign word_is_slice = recw.first && (recw_slice.kind == REC_SLICE);
  assign fenced_word = ctxrst.req && (recw.ctx == ctxrst.ctx);
  assign word_kind = recw.first ? rec_kind_e'(recw.data[7:0]) : record_kind;
  assign entry_low = ref_entry_t'(recw.data[127:0]);
  assign entry_high = ref_entry_t'(recw.data[255:128]);

  // Take record words only between slices, once every macroblock record is queued
  assign intake_open = rst_n && !decoder_busy && !slice_pending && !result_valid && stage_empty &&
      !drain_busy;

  always_comb begin
    recw.ready = 1'b0;
    if (intake_open) begin
      if (fenced_word) begin
        recw.ready = 1'b1;
      end else begin
        recw.ready = writer_ready && (!word_is_pic || picq.ready);
      end
    end
  end

  assign intake_take = recw.valid && recw.ready && !fenced_word;

  // Push the picture queue entry with the picture record
  assign picq.valid  = intake_open && recw.valid && word_is_pic && !fenced_word && writer_ready;
  assign picq.entry  = '{ctx: recw.ctx, job: recw.job, ring_offset: writer_offset};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_kind <= REC_PIC;
      record_word <= '0;
      ref_flags <= '0;
      slice_word <= '0;
      slice_ctx <= '0;
      slice_job <= '0;
      slice_pending <= 1'b0;
      geometry <= '0;
    end else begin
      if (recw.valid && recw.ready && recw.first) begin
        record_kind <= word_kind;
      end
      if (intake_take) begin
        record_word <= recw.first ? 6'd1 : (record_word + 6'd1);

        // Keep the substitute and error flags of both reference lists
        if ((word_kind == REC_SLICE) && !recw.first && (record_word >= 6'(SLICE_LIST0_WORD)) &&
            (record_word < 6'(SLICE_WEIGHT0_WORD))) begin
          logic list;
          logic [4:0] entry;
          list  = (record_word >= 6'(SLICE_LIST1_WORD));
          entry = {4'(record_word - (list ? 6'(SLICE_LIST1_WORD) : 6'(SLICE_LIST0_WORD))), 1'b0};
          ref_flags[list][entry] <= {entry_low.substitute, entry_low.errored};
          ref_flags[list][entry+5'd1] <= {entry_high.substitute, entry_high.errored};
        end
        if (word_is_pic) begin
          geometry[recw.ctx] <= '{
              width_mbs: recw_pic.width_mbs,
              height_mbs: recw_pic.height_mbs,
              structure: recw_pic.structure,
              chroma_format: recw_pic.chroma_format,
              mbaff: recw_pic.mbaff
          };
        end
        if (word_is_slice) begin
          slice_word <= recw_slice;
          slice_ctx  <= recw.ctx;
          slice_job  <= recw.job;
        end
        if (recw.last && (word_kind == REC_SLICE)) begin
          slice_pending <= 1'b1;
        end
      end
      if (slice_pending) begin
        slice_pending <= 1'b0;
      end
      if (ctxrst.req && ctxrst.mbsyn_done) begin
        geometry[ctxrst.ctx] <= '0;
      end
    end
  end

  // Geometry of the slice's picture
  always_comb begin
    slice_pic = '0;
    slice_pic.width_mbs = geometry[slice_ctx].width_mbs;
    slice_pic.height_mbs = geometry[slice_ctx].height_mbs;
    slice_pic.structure = geometry[slice_ctx].structure;
    slice_pic.chroma_format = geometry[slice_ctx].chroma_format;
    slice_pic.mbaff = geometry[slice_ctx].mbaff;
  end

  // Bit window
  logic [WIN_BITS-1:0] window;
  logic [WIN_COUNT_W-1:0] avail;
  logic ended;
  logic [2:0] byte_phase;
  logic rd_start;
  logic rd_flush;
  logic [USE_W-1:0] decoder_consume;
  logic bits_ready;
  logic lend_valid;
  logic [31:0] lend_data;
  logic [5:0] lend_count;
  logic lend_end;

  ntv_mbsyn_bitrd u_bitrd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bits.valid),
      .in_ready(bits_ready),
      .in_data(bits.data),
      .in_count(bits.count),
      .in_first(bits.first),
      .in_phase(bits.phase),
      .in_last(bits.last),
      .start(rd_start || drain_start),
      .flush(rd_flush || decoder_cancel || drain_flush),
      .window(window),
      .avail(avail),
      .ended(ended),
      .byte_phase(byte_phase),
      .consume(decoder_consume),
      .lend_valid(lend_valid),
      .lend_ready(cabac.bits_ready),
      .lend_data(lend_data),
      .lend_count(lend_count),
      .lend_end(lend_end),
      .lend_used(cabac.bits_used),
      .lend_release(cabac.bits_release)
  );

  assign bits.ready = bits_ready && rst_n;

  // Macroblock layer
  logic stage_we;
  logic [STAGE_ADDR_W-1:0] stage_addr;
  beat_t stage_data;
  logic commit;
  logic commit_bank;
  logic [STAGE_WORD_W-1:0] commit_words;
  logic [STAGE_BANKS-1:0] bank_busy;

  assign decoder_cancel = ctxrst.req && (ctxrst.ctx == slice_ctx) && decoder_busy;

  // Drain the data of a slice whose record a context reset dropped. The front end has already
  // sent or is sending that slice's bits, and no decoder start will take them, so the bit reader
  // is started on its own and flushed once it holds the first word.
  assign drain_start = recw.valid && recw.ready && fenced_word && recw.last &&
      (word_kind == REC_SLICE);
  assign drain_flush = drain_busy && ((avail != '0) || ended);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_busy <= 1'b0;
    end else if (drain_start) begin
      drain_busy <= 1'b1;
    end else if (drain_flush) begin
      drain_busy <= 1'b0;
    end
  end

  ntv_mbsyn_mbctl u_mbctl (
      .clk(clk),
      .rst_n(rst_n),
      .start(slice_pending),
      .slice(slice_word),
      .pic(slice_pic),
      .ref_flags(ref_flags),
      .cancel(decoder_cancel),
      .busy(decoder_busy),
      .finish(finish),
      .finish_bad(finish_bad),
      .finish_count(finish_count),
      .window(window),
      .avail(avail),
      .ended(ended),
      .byte_phase(byte_phase),
      .rd_start(rd_start),
      .rd_flush(rd_flush),
      .consume(decoder_consume),
      .bank_busy(bank_busy),
      .stage_we(stage_we),
      .stage_addr(stage_addr),
      .stage_data(stage_data),
      .commit(commit),
      .commit_bank(commit_bank),
      .commit_words(commit_words),
      .engine_bits_valid(lend_valid),
      .engine_bits_data(lend_data),
      .engine_bits_count(lend_count),
      .engine_bits_end(lend_end),
      .cabac(cabac)
  );

  // Record staging
  logic  stage_valid;
  logic  stage_ready;
  beat_t stage_out;
  ctx_t  stage_ctx;
  job_t  stage_job;

  ntv_mbsyn_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .stage_we(stage_we),
      .stage_addr(stage_addr),
      .stage_data(stage_data),
      .commit(commit),
      .commit_bank(commit_bank),
      .commit_words(commit_words),
      .commit_ctx(slice_ctx),
      .commit_job(slice_job),
      .bank_busy(bank_busy),
      .empty(stage_empty),
      .out_valid(stage_valid),
      .out_ready(stage_ready),
      .out_data(stage_out),
      .out_ctx(stage_ctx),
      .out_job(stage_job)
  );

  // Ring writer, fed by the staging copy-out or by record intake
  logic  writer_valid;
  beat_t writer_data;
  ctx_t  writer_ctx;
  job_t  writer_job;

  assign writer_valid = stage_valid || intake_take;
  assign writer_data  = stage_valid ? stage_out : recw.data;
  assign writer_ctx   = stage_valid ? stage_ctx : recw.ctx;
  assign writer_job   = stage_valid ? stage_job : recw.job;
  assign stage_ready  = writer_ready;

  ntv_mbsyn_ringwr u_ringwr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(writer_valid),
      .in_ready(writer_ready),
      .in_data(writer_data),
      .in_ctx(writer_ctx),
      .in_job(writer_job),
      .in_offset(writer_offset),
      .ctx_entry(ctxtab.entry),
      .rd_ptr(ring.rd_ptr),
      .wr_ptr(ring.wr_ptr),
      .fence(ctxrst.req),
      .fence_ctx(ctxrst.ctx),
      .clear(clear),
      .ctx_idle(ctx_idle),
      .req_valid(rec_wr.req_valid),
      .req_ready(rec_wr.req_ready),
      .req_addr(rec_wr.req_addr),
      .req_ctx(rec_wr.req_ctx),
      .req_job(rec_wr.req_job),
      .req_data(rec_wr.req_data),
      .req_strb(rec_wr.req_strb),
      .req_last(rec_wr.req_last),
      .rsp_valid(rec_wr.rsp_valid),
      .rsp_err(rec_wr.rsp_err)
  );

  // Slice outcome, held until ntv_dpb takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result <= '0;
    end else begin
      if (finish) begin
        result_valid <= 1'b1;
        result <= '{
            ctx: slice_ctx,
            job: slice_job,
            bad: finish_bad,
            first_mb: slice_word.first_mb,
            mb_count: finish_count
        };
      end else if (slice_res.ready || (ctxrst.req && (ctxrst.ctx == result.ctx))) begin
        result_valid <= 1'b0;
      end
    end
  end

  assign slice_res.valid = result_valid && !(ctxrst.req && (ctxrst.ctx == result.ctx));
  assign slice_res.result = result;

  // Context reset fence: drop the context's work, then clear its pointers
  assign ctxrst.mbsyn_done = ctxrst.req && !(decoder_busy && (slice_ctx == ctxrst.ctx)) &&
      !(slice_pending && (slice_ctx == ctxrst.ctx)) && stage_empty && ctx_idle[ctxrst.ctx];
  assign clear = ctxrst.mbsyn_done;

  // Completion fields of the context table are for other units
  logic unused;
  assign unused = (^ctxtab.cpl_base) ^ (^ctxtab.cpl_bytes);

endmodule
