// Top-level assertions
module ntv_top_check
  import ntv_pkg::*;
#(
    localparam int unsigned NUM_CLIENTS = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CLIENTS-1:0] req_valid,
    input ctx_t [NUM_CLIENTS-1:0] req_ctx,
    input job_t [NUM_CLIENTS-1:0] req_job,
    input logic fence_complete,
    input ctx_t fence_ctx,
    input logic alloc_valid,
    input job_t alloc_job,
    input logic [7:0] alloc_ctx,
    input logic [NUM_JOBS-1:0] job_valid_table
);

  // Client order of the request vectors in the bind below
  function automatic string client_name(input int unsigned client);
    case (client)
      0: return "host stream DMA";
      1: return "nal read";
      2: return "bectl read";
      3: return "mvp read";
      4: return "refc read";
      5: return "nal write";
      6: return "mbsyn write";
      7: return "mvp write";
      8: return "dbf write";
      default: return "dpb write";
    endcase
  endfunction

  // Mark the jobs of a context when its fence completes, until their number is allocated again
  logic [NUM_JOBS-1:0][7:0] job_ctx;
  logic [NUM_JOBS-1:0] fenced_done;
  logic [NUM_JOBS-1:0] fencing;
  logic [NUM_JOBS-1:0] fenced;

  always_comb begin
    for (int i = 0; i < NUM_JOBS; i++) begin
      fencing[i] = fence_complete && job_valid_table[i] && (job_ctx[i] == 8'(fence_ctx));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_ctx <= '0;
      fenced_done <= '0;
    end else begin
      for (int i = 0; i < NUM_JOBS; i++) begin
        if (alloc_valid && alloc_job == JOB_W'(i)) begin
          job_ctx[i] <= alloc_ctx;
          fenced_done[i] <= 1'b0;
        end else if (fencing[i]) begin
          fenced_done[i] <= 1'b1;
        end
      end
    end
  end

  // Include the cycle of completion itself, because ntv_mem sees a new request only from the
  // cycle after it is first offered
  assign fenced = fenced_done | fencing;

  // No memory request of a fenced job, also none that waited for the port through the fence
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    a_fence_no_request :
    assert property (@(posedge clk) disable iff (!rst_n) !(req_valid[c] && fenced[req_job[c]]))
    else
      $error(
          "%s offers a request of context %0d, job %0d, fenced with context %0d",
          client_name(
              c
          ),
          req_ctx[c],
          req_job[c],
          job_ctx[req_job[c]]
      );
  end

endmodule

bind ntv_top ntv_top_check u_top_check (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid({
      dpb_wr.req_valid,
      dbf_wr.req_valid,
      mvp_wr.req_valid,
      mbsyn_wr.req_valid,
      nal_wr.req_valid,
      refc_rd.req_valid,
      mvp_rd.req_valid,
      bectl_rd.req_valid,
      nal_rd.req_valid,
      host_dma_rd.req_valid
    }),
    .req_ctx({
      dpb_wr.req_ctx,
      dbf_wr.req_ctx,
      mvp_wr.req_ctx,
      mbsyn_wr.req_ctx,
      nal_wr.req_ctx,
      refc_rd.req_ctx,
      mvp_rd.req_ctx,
      bectl_rd.req_ctx,
      nal_rd.req_ctx,
      host_dma_rd.req_ctx
    }),
    .req_job({
      dpb_wr.req_job,
      dbf_wr.req_job,
      mvp_wr.req_job,
      mbsyn_wr.req_job,
      nal_wr.req_job,
      refc_rd.req_job,
      mvp_rd.req_job,
      bectl_rd.req_job,
      nal_rd.req_job,
      host_dma_rd.req_job
    }),
    .fence_complete(u_host.u_retire.fence_complete),
    .fence_ctx(u_host.u_retire.fence_ctx),
    .alloc_valid(u_host.u_retire.alloc_valid),
    .alloc_job(u_host.u_retire.alloc_job),
    .alloc_ctx(u_host.u_retire.alloc_ctx),
    .job_valid_table(u_host.u_retire.valid)
);
