// Test plan cover points
module ntv_cov_points
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if sync,
    ntv_motion_if motion,

    // Write channels at the top ports
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input axi_id_t m_axi_awid,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input beat_t m_axi_wdata,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input axi_id_t m_axi_bid
);

  localparam int unsigned RECON_STEP = 5;
  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned WRITES = 64;
  localparam axi_id_t COMPLETION_ID = 4'd0;
  localparam axi_id_t PIXEL_ID = 4'd4;
  localparam int unsigned INTRA_4X4_MODES = 9;

  // Macroblock at reconstruction
  logic mb_valid;
  mb_rec_t mb;

  assign mb_valid = rst_n && sync.intra_pulse && sync.step_valid[RECON_STEP] &&
      (sync.step_ctrl[RECON_STEP].conceal == CONCEAL_NONE);
  assign mb = sync.step_ctrl[RECON_STEP].rec;

  // Macroblock classes
  c_mb_i4x4 :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4));
  c_mb_i16x16 :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I16X16));
  c_mb_p_skip :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_P_SKIP));
  c_mb_inter_16x16 :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_INTER) && (mb.part == PART_16X16));
  c_mb_inter_16x8 :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_INTER) && (mb.part == PART_16X8));
  c_mb_inter_8x16 :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_INTER) && (mb.part == PART_8X16));
  c_mb_inter_8x8 :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_INTER) && (mb.part == PART_8X8));

  // Intra 4x4 prediction modes
  logic [INTRA_4X4_MODES-1:0] mode_seen;

  always_comb begin
    mode_seen = '0;
    for (int block = 0; block < 16; block++) begin
      for (int mode = 0; mode < INTRA_4X4_MODES; mode++) begin
        if (mb.intra_modes[block] == 4'(mode)) mode_seen[mode] = 1'b1;
      end
    end
  end

  // Name every mode, because Verilator merges the cover points of a generate loop
  c_intra_4x4_vertical :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[0]);
  c_intra_4x4_horizontal :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[1]);
  c_intra_4x4_dc :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[2]);
  c_intra_4x4_diagonal_down_left :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[3]);
  c_intra_4x4_diagonal_down_right :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[4]);
  c_intra_4x4_vertical_right :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[5]);
  c_intra_4x4_horizontal_down :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[6]);
  c_intra_4x4_vertical_left :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[7]);
  c_intra_4x4_horizontal_up :
  cover property (@(posedge clk) mb_valid && (mb.mb_class == MB_I4X4) && mode_seen[8]);

  // Luma sample positions of the motion vectors
  logic motion_valid;
  logic full_seen;
  logic half_seen;
  logic quarter_seen;

  assign motion_valid = rst_n && motion.valid && motion.ready && !motion.motion.intra;

  always_comb begin
    logic [1:0] frac_x;
    logic [1:0] frac_y;
    frac_x = '0;
    frac_y = '0;
    full_seen = 1'b0;
    half_seen = 1'b0;
    quarter_seen = 1'b0;
    for (int block = 0; block < 16; block++) begin
      for (int list = 0; list < 2; list++) begin
        if (motion.motion.blocks[block].pred_flags[list]) begin
          frac_x = motion.motion.blocks[block].mv[list].x[1:0];
          frac_y = motion.motion.blocks[block].mv[list].y[1:0];
          if (frac_x[0] || frac_y[0]) begin
            quarter_seen = 1'b1;
          end else if (frac_x[1] || frac_y[1]) begin
            half_seen = 1'b1;
          end else begin
            full_seen = 1'b1;
          end
        end
      end
    end
  end

  c_luma_full :
  cover property (@(posedge clk) motion_valid && full_seen);
  c_luma_half :
  cover property (@(posedge clk) motion_valid && half_seen);
  c_luma_quarter :
  cover property (@(posedge clk) motion_valid && quarter_seen);

  // Slice boundary inside a picture
  logic have_previous;
  logic [SLICE_SLOT_W-1:0] previous_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || sync.pic_start) begin
      have_previous <= 1'b0;
      previous_slot <= '0;
    end else if (mb_valid) begin
      have_previous <= 1'b1;
      previous_slot <= sync.step_ctrl[RECON_STEP].slice_slot;
    end
  end

  c_slice_boundary :
  cover property (@(posedge clk)
    mb_valid && have_previous && (sync.step_ctrl[RECON_STEP].slice_slot != previous_slot));

  // Write-response delay of every write, per ID in issue order
  logic [63:0] cycle;
  logic [IDS-1:0][WRITES-1:0][63:0] issued;
  logic [IDS-1:0][5:0] issue_head;
  logic [IDS-1:0][5:0] issue_tail;
  logic [IDS-1:0][63:0] last_delay;

  // Write data follows the address order, so the first beat of each burst names its ID
  axi_id_t [WRITES-1:0] data_ids;
  logic [5:0] data_head;
  logic [5:0] data_tail;
  logic data_first;
  logic [WRITES-1:0] pic_entry;
  logic [5:0] pic_head;
  logic [5:0] pic_tail;
  logic [63:0] response_delay;

  assign response_delay = cycle - issued[m_axi_bid][issue_head[m_axi_bid]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      issue_head <= '0;
      issue_tail <= '0;
      last_delay <= '0;
      data_head <= '0;
      data_tail <= '0;
      data_first <= 1'b1;
      pic_head <= '0;
      pic_tail <= '0;
    end else begin
      cycle <= cycle + 64'd1;

      // Note each address by ID
      if (m_axi_awvalid && m_axi_awready) begin
        issued[m_axi_awid][issue_tail[m_axi_awid]] <= cycle;
        issue_tail[m_axi_awid] <= issue_tail[m_axi_awid] + 6'd1;
        data_ids[data_tail] <= m_axi_awid;
        data_tail <= data_tail + 6'd1;
      end

      // Mark completion bursts that carry a PIC entry
      if (m_axi_wvalid && m_axi_wready) begin
        data_first <= m_axi_wlast;
        if (data_first && (data_ids[data_head] == COMPLETION_ID)) begin
          pic_entry[pic_tail] <= (m_axi_wdata[7:0] == 8'(CPL_PIC));
          pic_tail <= pic_tail + 6'd1;
        end
        if (m_axi_wlast) data_head <= data_head + 6'd1;
      end

      // Measure each response
      if (m_axi_bvalid && m_axi_bready) begin
        issue_head[m_axi_bid] <= issue_head[m_axi_bid] + 6'd1;
        last_delay[m_axi_bid] <= response_delay;
        if (m_axi_bid == COMPLETION_ID) pic_head <= pic_head + 6'd1;
      end
    end
  end

  c_pic_after_slower_pixels :
  cover property (@(posedge clk)
    rst_n && m_axi_bvalid && m_axi_bready && (m_axi_bid == COMPLETION_ID) &&
    (pic_head != pic_tail) && pic_entry[pic_head] && (last_delay[PIXEL_ID] > response_delay));

endmodule
