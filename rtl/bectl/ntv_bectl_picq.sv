// Picture queue
module ntv_bectl_picq
  import ntv_pkg::*;
#(
    localparam int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    ntv_picq_if.sink picq,

    // Back end holds a picture
    input logic be_busy,

    // Queued entries, oldest first
    output logic [DEPTH-1:0] entry_valid,
    output picq_entry_t [DEPTH-1:0] entry,
    input logic take,

    // Context reset fence
    input  logic drop,
    input  ctx_t drop_ctx,
    output logic holds_drop_ctx
);

  localparam int unsigned HEAD = 0;
  localparam int unsigned NEXT = 1;

  logic [COUNT_W-1:0] count;
  logic push;
  logic push_keep;
  logic [DEPTH-1:0] fenced;
  logic [DEPTH-1:0] keep;

  // Refuse a push while the back end and the queue hold two pictures between them
  assign picq.ready = rst_n && ((count + COUNT_W'(be_busy)) < COUNT_W'(DEPTH));
  assign push = picq.valid && picq.ready;
  assign push_keep = push && !(drop && (picq.entry.ctx == drop_ctx));

  // Find entries that stay
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      fenced[i] = drop && entry_valid[i] && (entry[i].ctx == drop_ctx);
    end
    keep[HEAD] = entry_valid[HEAD] && !take && !fenced[HEAD];
    keep[NEXT] = entry_valid[NEXT] && !fenced[NEXT];
  end

  assign holds_drop_ctx = |fenced;
  assign count = COUNT_W'(entry_valid[HEAD]) + COUNT_W'(entry_valid[NEXT]);

  // Compact the kept entries and append the push
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry <= '0;
    end else begin
      entry_valid[HEAD] <= keep[HEAD] || keep[NEXT] || push_keep;
      entry_valid[NEXT] <= (keep[HEAD] && keep[NEXT]) || ((keep[HEAD] || keep[NEXT]) && push_keep);
      if (!keep[HEAD]) begin
        if (keep[NEXT]) begin
          entry[HEAD] <= entry[NEXT];
        end else if (push_keep) begin
          entry[HEAD] <= picq.entry;
        end
      end
      if (!(keep[HEAD] && keep[NEXT]) && (keep[HEAD] || keep[NEXT]) && push_keep) begin
        entry[NEXT] <= picq.entry;
      end
    end
  end

endmodule
