// One-port rule of the POC offsets of ntv_nal_store
module ntv_nal_oneport (
    input logic clk,
    input logic rst_n,
    input logic build_start,
    input logic build_pps,
    input logic offset_wr,
    input logic commit,
    input logic act_busy,
    input logic [1:0] bank_wr,
    input logic ram_rd_en,
    input logic rd_bank
);

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Start from reset
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Parser rule of ntv_nal: a parameter set is built only after its build_start and up to its
  // commit, never while a slice activates, and only an SPS has offsets. The same rule is a_build_order in
  // ntv_nal_store_check.
  logic build_live;
  logic build_sps;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_live <= 1'b0;
      build_sps  <= 1'b0;
    end else if (build_start) begin
      build_live <= 1'b1;
      build_sps  <= !build_pps;
    end else if (commit || act_busy) begin
      build_live <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      if (build_start) begin
        assume (!act_busy && !offset_wr && !commit);
      end
      if (offset_wr || commit) begin
        assume (build_live && !act_busy);
      end
      if (offset_wr) begin
        assume (build_sps);
      end
    end
  end

  // Offset entries
  always_comb begin
    if (rst_n && !first_cycle) begin
      assert ((bank_wr & {ram_rd_en && rd_bank, ram_rd_en && !rd_bank}) == '0);
    end
  end

endmodule

bind ntv_nal_store ntv_nal_oneport u_oneport (
    .clk(clk),
    .rst_n(rst_n),
    .build_start(build_start),
    .build_pps(build_pps),
    .offset_wr(offset_wr),
    .commit(commit),
    .act_busy(act_req || (act_state != ACT_IDLE)),
    .bank_wr(bank_wr),
    .ram_rd_en(ram_rd_en),
    .rd_bank(ram_rd_addr[5])
);
