// Random read and write clients for the memory port test

// Expected content of the read areas
function automatic logic [7:0] mem_pattern(longint unsigned addr);
  return 8'(addr) ^ 8'(addr >> 8) ^ 8'(addr >> 16) ^ 8'h5A;
endfunction

module mem_rd_client
  import ntv_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input logic clk,
    input logic rst_n,
    ntv_mem_rd_if.client port
);

  // Test controls
  bit enable = 0;
  int unsigned max_outstanding = 8;
  longint unsigned area_base = 0;
  int unsigned area_bursts = 64;
  int unsigned gap_pct = 30;
  int ctx_fixed = -1;  // context of every request, random when negative
  int unsigned request_limit = 0;  // requests of a limited run, none when zero
  longint unsigned last_area_base = 0;  // area of the last request of a limited run, when set

  // Results
  int unsigned issued = 0;
  int unsigned requested = 0;
  int unsigned finished = 0;
  int unsigned errors = 0;
  int unsigned err_bursts = 0;
  int unsigned mismatches = 0;
  bit [NUM_JOBS-1:0] err_jobs = '0;

  typedef struct {
    longint unsigned addr;
    ctx_t ctx;
    job_t job;
  } pending_t;

  pending_t pending[$];
  int unsigned beat = 0;
  bit burst_err = 0;

  initial begin
    port.req_valid = 1'b0;
    port.req_addr  = '0;
    port.req_ctx   = '0;
    port.req_job   = '0;
  end

  always @(posedge clk) begin
    pending_t request;
    if (!rst_n) begin
      port.req_valid <= 1'b0;
      pending.delete();
      beat = 0;
      burst_err = 0;
    end else begin

      // Check returned data against the pattern, in request order
      if (port.rsp_valid) begin
        if (pending.size() == 0) begin
          $error("read client %0d: response without a request", CLIENT);
          errors++;
        end else begin
          request = pending[0];
          if (port.rsp_err) burst_err = 1;
          if (!port.rsp_err) begin
            for (int i = 0; i < 32; i++) begin
              if (port.rsp_data[8*i+:8] != mem_pattern(
                      request.addr + longint'(beat * 32 + i)
                  )) begin
                mismatches++;
              end
            end
          end
          if (port.rsp_last != (beat == 1)) begin
            $error("read client %0d: last on beat %0d", CLIENT, beat);
            errors++;
          end
          beat++;
          if (port.rsp_last) begin
            if (burst_err) begin
              err_bursts++;
              err_jobs[request.job] = 1'b1;
            end
            void'(pending.pop_front());
            finished++;
            beat = 0;
            burst_err = 0;
          end
        end
      end

      // Issue requests; hold each until taken
      if (port.req_valid && port.req_ready) begin
        request.addr = longint'(port.req_addr);
        request.ctx  = port.req_ctx;
        request.job  = port.req_job;
        pending.push_back(request);
        issued++;
        port.req_valid <= 1'b0;
      end
      if ((!port.req_valid || port.req_ready) && enable &&
          (request_limit == 0 || requested < request_limit) &&
          (pending.size() + 1 < max_outstanding) && ($urandom % 100 >= gap_pct)) begin
        requested++;
        port.req_valid <= 1'b1;
        port.req_addr <= addr_t'(((requested == request_limit && last_area_base != 0) ?
            last_area_base : area_base) + longint'(($urandom % area_bursts) * 64));
        port.req_ctx <= (ctx_fixed < 0) ? ctx_t'($urandom) : ctx_t'(ctx_fixed);
        port.req_job <= job_t'(CLIENT);
      end
    end
  end

  function automatic int unsigned outstanding();
    return pending.size() + (port.req_valid ? 1 : 0);
  endfunction

  // Reads of one context taken and not yet answered
  function automatic int unsigned ctx_pending(ctx_t ctx);
    int unsigned count;
    count = 0;
    foreach (pending[i]) if (pending[i].ctx == ctx) count++;
    return count;
  endfunction

  // The read answered in this cycle, sampled between clock edges
  function automatic bit answering(output ctx_t ctx, output job_t job, output bit err);
    ctx = '0;
    job = '0;
    err = 0;
    if (!rst_n || !port.rsp_valid || !port.rsp_last || pending.size() == 0) return 0;
    ctx = pending[0].ctx;
    job = pending[0].job;
    err = burst_err || port.rsp_err;
    return 1;
  endfunction

endmodule

module mem_wr_client
  import ntv_pkg::*;
#(
    parameter int unsigned CLIENT = 0
) (
    input logic clk,
    input logic rst_n,
    ntv_mem_wr_if.client port
);

  // Test controls
  bit enable = 0;
  int unsigned max_outstanding = 8;
  longint unsigned area_base[NUM_CTX];
  int unsigned area_bursts = 32;
  int unsigned gap_pct = 30;
  bit plant_bad = 0;  // next burst goes below its area
  longint unsigned bad_addr = 0;
  int ctx_fixed = -1;  // context of every burst, random when negative
  int job_fixed = -1;  // job of every burst, 8 + CLIENT when negative
  int unsigned request_limit = 0;  // bursts of a limited run, none when zero
  longint unsigned last_area_base = 0;  // area of the last burst of a limited run, when set
  bit last_bad = 0;  // the last burst of a limited run goes to bad_addr

  // Results
  int unsigned issued = 0;
  int unsigned requested = 0;
  int unsigned finished = 0;
  int unsigned errors = 0;
  int unsigned err_bursts = 0;
  int unsigned dropped_seen = 0;
  bit [NUM_JOBS-1:0] err_jobs = '0;

  // Expected memory: bytes of bursts answered OKAY
  logic [7:0] shadow[longint unsigned];

  typedef struct {
    longint unsigned addr;
    ctx_t ctx;
    job_t job;
    logic [511:0] data;
    logic [63:0] strb;
    bit bad;
  } pending_t;

  pending_t pending[$];
  pending_t current;
  bit second = 0;

  initial begin
    port.req_valid = 1'b0;
    port.req_addr  = '0;
    port.req_ctx   = '0;
    port.req_job   = '0;
    port.req_data  = '0;
    port.req_strb  = '0;
    port.req_last  = 1'b0;
  end

  always @(posedge clk) begin
    pending_t done;
    ctx_t ctx;
    if (!rst_n) begin
      port.req_valid <= 1'b0;
      pending.delete();
      second = 0;
    end else begin

      // Responses in request order
      if (port.rsp_valid) begin
        if (pending.size() == 0) begin
          $error("write client %0d: response without a request", CLIENT);
          errors++;
        end else begin
          done = pending.pop_front();
          finished++;
          if (done.bad && !port.rsp_err) begin
            $error("write client %0d: planted write at 0x%0h answered OKAY", CLIENT, done.addr);
            errors++;
          end
          if (done.bad) dropped_seen++;
          if (port.rsp_err && !done.bad) begin
            err_bursts++;
            err_jobs[done.job] = 1'b1;
          end
          if (!port.rsp_err) begin
            for (int i = 0; i < 64; i++) begin
              if (done.strb[i]) shadow[done.addr+longint'(i)] = done.data[8*i+:8];
            end
          end
        end
      end

      // Drive two beats per burst
      if (port.req_valid && port.req_ready) begin
        if (!second) begin
          second = 1;
          pending.push_back(current);
          port.req_data <= current.data[511:256];
          port.req_strb <= current.strb[63:32];
          port.req_last <= 1'b1;
        end else begin
          second = 0;
          issued++;
          port.req_valid <= 1'b0;
        end
      end
      if (!second && (!port.req_valid || port.req_ready) && (enable || plant_bad) &&
          (request_limit == 0 || requested < request_limit) &&
          (pending.size() + 1 < max_outstanding) && ($urandom % 100 >= gap_pct)) begin
        requested++;
        ctx = (ctx_fixed < 0) ? ctx_t'($urandom) : ctx_t'(ctx_fixed);
        if (requested == request_limit && last_bad) plant_bad = 1;
        current.bad = plant_bad;
        current.ctx = ctx;
        current.addr = plant_bad ? bad_addr :
            ((requested == request_limit && last_area_base != 0) ? last_area_base :
            area_base[ctx]) + longint'(($urandom % area_bursts) * 64);
        plant_bad = 0;
        current.job = (job_fixed < 0) ? job_t'(8 + CLIENT) : job_t'(job_fixed);
        for (int i = 0; i < 16; i++) current.data[32*i+:32] = $urandom;
        current.strb = ($urandom % 4 == 0) ? {$urandom, $urandom} : '1;
        port.req_valid <= 1'b1;
        port.req_addr  <= addr_t'(current.addr);
        port.req_ctx   <= ctx;
        port.req_job   <= current.job;
        port.req_data  <= current.data[255:0];
        port.req_strb  <= current.strb[31:0];
        port.req_last  <= 1'b0;
      end
    end
  end

  function automatic int unsigned outstanding();
    return pending.size() + (port.req_valid ? 1 : 0);
  endfunction

  // Bursts of one context taken and not yet answered
  function automatic int unsigned ctx_pending(ctx_t ctx);
    int unsigned count;
    count = 0;
    foreach (pending[i]) if (pending[i].ctx == ctx) count++;
    return count;
  endfunction

  // The burst answered in this cycle, sampled between clock edges
  function automatic bit answering(output ctx_t ctx, output job_t job, output bit err,
                                   output bit bad);
    ctx = '0;
    job = '0;
    err = 0;
    bad = 0;
    if (!rst_n || !port.rsp_valid || pending.size() == 0) return 0;
    ctx = pending[0].ctx;
    job = pending[0].job;
    err = port.rsp_err;
    bad = pending[0].bad;
    return 1;
  endfunction

endmodule
