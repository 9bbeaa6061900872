// Stand-in front end: takes job beats and bytes, answers with PIC entries and job results

typedef struct {
  int kind;
  int ctx;
  longint tag;
  int length;
  int slots;
  int slot_bytes;
  longint unsigned addr;
} fe_job_t;

typedef struct {
  job_t job;
  int ctx;
  longint tag;
  longint unsigned due;
  int pics;
  int kind;
} fe_done_t;

typedef struct {
  int ctx;
  longint tag;
  int slot;
  int poc;
} fe_pic_t;

int unsigned fe_ready_pct = 70;
int unsigned fe_conceal_pct = 25;
longint fe_skip_tag = -1;  // bytes of this DECODE are not compared
int unsigned fe_delay_max = 300;
fe_job_t fe_expect[$];
fe_done_t fe_pending[$];
fe_pic_t fe_pics_sent[$];
fe_job_t fe_cur;
job_t fe_cur_job;
bit fe_in_data = 0;
int fe_got = 0;
int unsigned fe_errors = 0;
int unsigned fe_jobs_seen = 0;
int unsigned fe_results_sent = 0;
int unsigned fe_bytes_seen = 0;
int unsigned fe_pic_done_count = 0;
int fe_poc = 0;
longint unsigned fe_cycle = 0;
bit [NUM_CTX-1:0] fe_fenced = '0;
bit [NUM_CTX-1:0] fe_hold = '0;  // results of these contexts wait
int unsigned fe_fence_count = 0;
int unsigned fe_fence_wait = 0;
int fe_fence_ctx = -1;
longint unsigned fe_fence_start = 0;  // simulation times of the last fence
longint unsigned fe_fence_end = 0;
job_t fe_job_of[longint];  // job number of each tag that reached the front end
int fe_pics_of[longint];  // PIC entries of a tag, where a case fixes them

function automatic void fe_error(string text);
  $error("front end model: %s", text);
  fe_errors++;
endfunction

// Queue a finished job for its result, unless its context is being reset
function automatic void fe_finish(fe_job_t job_info, job_t number);
  fe_done_t entry;
  if (fe_fenced[job_info.ctx]) return;
  entry.job = number;
  entry.ctx = job_info.ctx;
  entry.tag = job_info.tag;
  entry.kind = job_info.kind;
  entry.due = fe_cycle + longint'($urandom % (fe_delay_max + 1));
  case (job_info.kind)
    JOB_DECODE: entry.pics = $urandom % 3;
    JOB_FLUSH: entry.pics = 1 + $urandom % 3;
    default: entry.pics = 0;
  endcase
  if (fe_pics_of.exists(job_info.tag)) entry.pics = fe_pics_of[job_info.tag];
  fe_pending.push_back(entry);
endfunction

// Stream sink
always @(posedge clk) begin
  fe_job_t expect_job;
  int count;
  fe_cycle++;
  if (!rst_n) begin
    stream.ready <= 1'b0;
    fe_in_data = 0;
  end else begin
    if (stream.valid && stream.ready) begin
      if (stream.is_job) begin
        fe_jobs_seen++;
        if (fe_in_data) fe_error("job beat inside a DECODE's data");
        if (fe_expect.size() == 0) begin
          fe_error($sformatf("unexpected job ctx=%0d tag=%0d", stream.job.ctx, stream.job.tag));
        end else begin
          expect_job = fe_expect.pop_front();
          if (int'(stream.job.kind) != expect_job.kind || int'(stream.job.ctx) != expect_job.ctx ||
              longint'(stream.job.tag) != expect_job.tag ||
              int'(stream.job.length) != expect_job.length ||
              int'(stream.job.slots) != expect_job.slots ||
              int'(stream.job.slot_bytes) != expect_job.slot_bytes) begin
            fe_error($sformatf(
                     "job beat kind=%0d ctx=%0d tag=%0d len=%0d, expected kind=%0d ctx=%0d tag=%0d len=%0d",
                     stream.job.kind, stream.job.ctx, stream.job.tag, stream.job.length,
                     expect_job.kind, expect_job.ctx, expect_job.tag, expect_job.length));
          end
          fe_cur = expect_job;
          fe_cur_job = stream.job.job;
          fe_job_of[expect_job.tag] = stream.job.job;
          if (expect_job.kind == JOB_DECODE && expect_job.length > 0) begin
            fe_in_data = 1;
            fe_got = 0;
          end else begin
            fe_finish(expect_job, stream.job.job);
          end
        end
      end else begin
        if (!fe_in_data) begin
          fe_error("data beat outside a DECODE");
        end else begin
          count = (fe_cur.length - fe_got > 32) ? 32 : fe_cur.length - fe_got;
          if (int'(stream.bytes) != count) begin
            fe_error($sformatf("tag %0d: beat carries %0d bytes, expected %0d", fe_cur.tag,
                               stream.bytes, count));
          end
          if (stream.last != (fe_got + count == fe_cur.length)) begin
            fe_error($sformatf("tag %0d: last=%0b at byte %0d of %0d", fe_cur.tag, stream.last,
                               fe_got + count, fe_cur.length));
          end
          for (int i = 0; i < count && fe_cur.tag != fe_skip_tag; i++) begin
            if (stream.data[8*i+:8] != u_axi_mem.mem_read8(fe_cur.addr + longint'(fe_got + i))) begin
              fe_error($sformatf("tag %0d: byte %0d is 0x%02h, memory holds 0x%02h", fe_cur.tag,
                                 fe_got + i, stream.data[8*i+:8],
                                 u_axi_mem.mem_read8(fe_cur.addr + longint'(fe_got + i))));
              break;
            end
          end
          fe_got += count;
          fe_bytes_seen += count;
          if (stream.last || fe_got >= fe_cur.length) begin
            fe_in_data = 0;
            fe_finish(fe_cur, fe_cur_job);
          end
        end
      end
    end
    stream.ready <= ($urandom % 100) < fe_ready_pct;
  end
end

// Results: PIC entries first, then the job result; contexts finish in any order
bit fe_busy = 0;
fe_done_t fe_now;
int fe_pics_left = 0;

always @(posedge clk) begin
  fe_pic_t pic_entry;
  int pick;
  bit seen[int];
  if (!rst_n) begin
    cmpl.pic_valid <= 1'b0;
    cmpl.job_valid <= 1'b0;
    fe_busy = 0;
  end else begin
    if (cmpl.pic_done) fe_pic_done_count++;
    if (cmpl.pic_valid && cmpl.pic_ready) begin
      pic_entry.ctx = int'(cmpl.pic.ctx);
      pic_entry.tag = longint'(cmpl.pic.tag);
      pic_entry.slot = int'(cmpl.pic.slot);
      pic_entry.poc = int'(cmpl.pic.word2);
      fe_pics_sent.push_back(pic_entry);
      cmpl.pic_valid <= 1'b0;
      fe_pics_left--;
    end else if (cmpl.job_valid && cmpl.job_ready) begin
      cmpl.job_valid <= 1'b0;
      fe_results_sent++;
      fe_busy = 0;
    end else if (!fe_busy) begin
      pick = -1;
      seen.delete();
      foreach (fe_pending[i]) begin
        if (!seen.exists(fe_pending[i].ctx) && !fe_hold[fe_pending[i].ctx]) begin
          seen[fe_pending[i].ctx] = 1;
          if (fe_pending[i].due <= fe_cycle && (pick < 0 || ($urandom % 2) == 0)) pick = i;
        end
      end
      if (pick >= 0) begin
        fe_now = fe_pending[pick];
        fe_pending.delete(pick);
        fe_busy = 1;
        fe_pics_left = fe_now.pics;
      end
    end else if (!cmpl.pic_valid && !cmpl.job_valid) begin
      if (fe_fenced[fe_now.ctx]) begin
        // Drop the result of a job whose context was reset while it waited
        fe_busy = 0;
      end else if (fe_pics_left > 0) begin
        cmpl.pic_valid <= 1'b1;
        cmpl.pic <= '0;
        cmpl.pic.kind <= CPL_PIC;
        cmpl.pic.ctx <= 8'(fe_now.ctx);
        cmpl.pic.code <= PS_FRAME;
        cmpl.pic.slot <= 8'($urandom % 18);
        cmpl.pic.tag <= tag_t'(fe_now.tag);
        cmpl.pic.word2 <= 32'(fe_poc);
        fe_poc += 2;
      end else if (fe_pic_done_count >= fe_pics_sent.size()) begin
        // Finish a job only once every PIC entry sent has its pic_done, as ntv_dpb does
        cmpl.job_valid <= 1'b1;
        cmpl.job <= fe_now.job;
        cmpl.status <= (fe_now.kind == JOB_DECODE && ($urandom % 100) < fe_conceal_pct) ? ST_CONCEALED : ST_OK;
        cmpl.slices <= 32'($urandom % 9);
        cmpl.bad_slices <= '0;
      end
    end
  end
end

// Context reset: drop the context's pending results and acknowledge after a while
always @(posedge clk) begin
  if (!rst_n) begin
    ctxrst.nal_done <= 1'b0;
    ctxrst.dpb_done <= 1'b0;
    ctxrst.mbsyn_done <= 1'b0;
    ctxrst.be_done <= 1'b0;
    fe_fenced = '0;
    fe_fence_wait = 0;
  end else if (ctxrst.req) begin
    if (!fe_fenced[ctxrst.ctx]) begin
      fe_fenced[ctxrst.ctx] = 1'b1;
      fe_fence_count++;
      fe_fence_ctx = int'(ctxrst.ctx);
      fe_fence_start = $time;
      fe_fence_wait = 0;
      for (int i = fe_pending.size() - 1; i >= 0; i--) begin
        if (fe_pending[i].ctx == int'(ctxrst.ctx)) fe_pending.delete(i);
      end
    end
    fe_fence_wait++;
    if (fe_fence_wait > 20) begin
      ctxrst.nal_done <= 1'b1;
      ctxrst.dpb_done <= 1'b1;
      ctxrst.mbsyn_done <= 1'b1;
      ctxrst.be_done <= 1'b1;
    end
  end else begin
    ctxrst.nal_done <= 1'b0;
    ctxrst.dpb_done <= 1'b0;
    ctxrst.mbsyn_done <= 1'b0;
    ctxrst.be_done <= 1'b0;
    if (fe_fenced != '0) fe_fence_end = $time;
    fe_fenced = '0;
  end
end
