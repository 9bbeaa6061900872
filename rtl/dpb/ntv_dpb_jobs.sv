// Job accounting and results
module ntv_dpb_jobs
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
#(
    parameter int unsigned PEND_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Job started by ntv_nal, and the job in work
    input logic start,
    input job_desc_t start_job,
    input job_t job,

    // Events of the job in work
    input job_note_t note,

    // Slice results, pictures reconstructed and PIC entries written
    input logic result_in_valid,
    input job_t result_in_job,
    input logic result_in_bad,
    input logic picdone_valid,
    input pic_done_t picdone_info,
    input logic popped,
    input job_t popped_job,

    // Context reset
    input ctx_t fence_ctx,
    input logic fence_done,
    output logic [NUM_CTX-1:0] abandoned,
    output ctx_t result_owner,

    // Results to ntv_host
    output logic result_valid,
    input logic result_ready,
    output job_t result_job,
    output status_e result_status,
    output logic [31:0] result_slices,
    output logic [31:0] result_bad
);

  logic [NUM_JOBS-1:0] active;
  logic [NUM_JOBS-1:0] done;
  logic [NUM_JOBS-1:0] job_concealed;
  logic [NUM_JOBS-1:0] job_unsupported;
  logic [NUM_JOBS-1:0] job_timeout;
  logic [NUM_JOBS-1:0][PEND_W-1:0] pics;
  logic [NUM_JOBS-1:0][PEND_W-1:0] outs;
  logic [NUM_JOBS-1:0][31:0] slices;
  logic [NUM_JOBS-1:0][31:0] bad;
  ctx_t [NUM_JOBS-1:0] owner;

  // An abandoned picture of a running job stops its context until the fence. The back end's own
  // give-up also ends the job TIMEOUT, and that result starts the fence. A record read error or a
  // fence of the context resets it through ntv_host in any case.
  logic report_live;
  logic abandon;
  logic timeout_abort;
  assign report_live = active[picdone_info.job] && (owner[picdone_info.job] == picdone_info.ctx);
  assign abandon = picdone_valid && picdone_info.aborted && report_live;
  assign timeout_abort = abandon && picdone_info.timeout;

  // Count each job from both sides, so events of one job in the same cycle add up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
      done <= '0;
      job_concealed <= '0;
      job_unsupported <= '0;
      job_timeout <= '0;
      pics <= '0;
      outs <= '0;
      slices <= '0;
      bad <= '0;
      owner <= '0;
      abandoned <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        logic mine;
        logic pic_done_here;
        logic pop_here;
        mine = (job == job_t'(j));
        pic_done_here = picdone_valid && (picdone_info.job == job_t'(j)) && (pics[j] != '0);
        pop_here = popped && (popped_job == job_t'(j)) && (outs[j] != '0);
        pics[j] <= pics[j] + PEND_W'(mine && note.pic_started) - PEND_W'(pic_done_here);
        outs[j] <= outs[j] + PEND_W'(mine && note.pic_output) - PEND_W'(pop_here);
        slices[j] <= slices[j] + 32'(mine && note.slice_seen);
        bad[j] <= bad[j] + 32'(mine && note.slice_bad) + 32'(result_in_valid && result_in_bad && (result_in_job == job_t'(j)));
        if (mine && note.ended) begin
          done[j] <= 1'b1;
        end
        if ((mine && note.concealed) || (picdone_valid && (picdone_info.job == job_t'(j)) && (picdone_info.errmb != '0))) begin
          job_concealed[j] <= 1'b1;
        end
        if (mine && note.unsupported) begin
          job_unsupported[j] <= 1'b1;
        end
        if (timeout_abort && (picdone_info.job == job_t'(j))) begin
          job_timeout[j] <= 1'b1;
        end
        if (result_valid && result_ready && (result_job == job_t'(j))) begin
          active[j] <= 1'b0;
        end
        // The host ends the reset context's unreported jobs, so no result may follow for them. A job
        // of another context that starts in this cycle can reuse the number of such a job.
        if (fence_done && (owner[j] == fence_ctx)) begin
          active[j] <= 1'b0;
        end
      end
      if (abandon) begin
        abandoned[picdone_info.ctx] <= 1'b1;
      end
      if (fence_done) begin
        abandoned[fence_ctx] <= 1'b0;
      end

      if (start) begin
        active[start_job.job] <= 1'b1;
        done[start_job.job] <= 1'b0;
        job_concealed[start_job.job] <= 1'b0;
        job_unsupported[start_job.job] <= 1'b0;
        job_timeout[start_job.job] <= 1'b0;
        pics[start_job.job] <= '0;
        outs[start_job.job] <= '0;
        slices[start_job.job] <= '0;
        bad[start_job.job] <= '0;
        owner[start_job.job] <= start_job.ctx;
      end
    end
  end

  // Results of the jobs of an abandoned context wait for its fence, which ends them ABORTED, all but
  // the one marked for TIMEOUT. No result of the reset context is loaded while dpb_done is high,
  // because the fence can complete in that cycle and the host has already ended those jobs.
  logic result_found;
  job_t result_pick;
  always_comb begin
    result_found = 1'b0;
    result_pick  = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (active[j] && done[j] && (pics[j] == '0) && (outs[j] == '0) &&
          !(abandoned[owner[j]] && !job_timeout[j]) && !(fence_done && (owner[j] == fence_ctx))) begin
        result_found = 1'b1;
        result_pick  = job_t'(j);
      end
    end
  end

  // The result presented stays until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_job   <= '0;
    end else if (!result_valid || result_ready) begin
      result_valid <= result_found && !(result_valid && (result_pick == result_job));
      result_job   <= result_pick;
    end
  end

  // A bad slice makes the job CONCEALED even when its picture lost no macroblock
  assign result_status = job_timeout[result_job] ? ST_TIMEOUT :
      (job_unsupported[result_job] ? ST_UNSUPPORTED :
       ((job_concealed[result_job] || (bad[result_job] != '0)) ? ST_CONCEALED : ST_OK));
  assign result_slices = slices[result_job];
  assign result_owner = owner[result_job];
  assign result_bad = bad[result_job];

  // Fields the accounting does not use
  logic unused;
  assign unused = ^{start_job, picdone_info};

endmodule
