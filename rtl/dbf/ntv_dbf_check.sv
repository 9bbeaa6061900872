// ntv_dbf assertions
module ntv_dbf_check
  import ntv_pkg::*;
  import ntv_dbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pulse,
    input logic ready,
    input logic step_valid,
    input mb_ctrl_t step_ctrl,
    input mb_ctrl_t ctrl_copy,
    input logic motion_valid,
    input logic motion_ready,
    input mb_motion_t motion,
    input logic mb_start,
    input logic [3:0] motion_count,
    input logic req_valid,
    input logic req_ready,
    input addr_t req_addr,
    input logic req_last,
    input logic [5:0] outstanding,
    input logic rsp_valid,
    input logic picdone,
    input logic pic_open,
    input logic pic_start,
    input logic write_idle,
    input logic picdone_aborted,
    input logic picdone_timeout,
    input logic line_rd_en,
    input logic line_wr_en,
    input logic bank,
    input logic recon_wr_en,
    input logic recon_wr_bank,
    input logic [1:0] recon_wr,
    input logic [1:0] recon_rd,
    input logic loading,
    input logic [4:0] row_index,
    input logic gather_valid,
    input logic write_start,
    input logic writing,
    input segment_t segment,
    input logic mbaff,
    input logic field_mb,
    input logic bottom,
    input logic unit_end,
    input logic row_valid,
    input logic [4:0] placed_row
);

  // Only the kind and group of a segment matter here
  logic unused;
  assign unused = ^{segment.cr, segment.field_top, segment.parity, segment.edge_index};

  // Pulses only come while the stage is ready
  a_pulse_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |-> ready);

  // The local copy of the step control equals the control of step 6 while it holds a macroblock
  a_ctrl_copy :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> ctrl_copy == step_ctrl);

  // A report names a picture that started and has not been reported
  a_report_open :
  assert property (@(posedge clk) disable iff (!rst_n) picdone |-> pic_open);

  // A picture starts only once every write of the picture before has been taken and answered,
  // so no burst goes out under the next picture's context and job
  a_start_writes_done :
  assert property (@(posedge clk) disable iff (!rst_n) pic_start |-> write_idle && !req_valid);

  a_report_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) picdone && picdone_timeout |-> picdone_aborted);

  // Nothing is accepted during reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !ready && !motion_ready);

  // Offered motion stays until taken
  a_motion_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    motion_valid && !motion_ready |=> motion_valid && $stable(
      motion
  ));

  // Every macroblock finds its motion waiting
  a_motion_present :
  assert property (@(posedge clk) disable iff (!rst_n) mb_start |-> motion_count != '0);

  // Bursts hold their request until accepted and are 64-byte aligned
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_last
  ));

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_addr[5:0] == '0);

  // Responses never outnumber bursts, and a picture is done only when all have come back
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding != '0);

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) picdone |-> outstanding == '0 && !req_valid);

  // A unit's bursts are taken only after the previous ones have all launched
  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) write_start |-> !writing);

  // The line buffer has one port
  a_line_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_rd_en && line_wr_en));

  // Rows arrive in the bank of the current step; the proof oneport_dbf_recon assumes this
  a_recon_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n) recon_wr_en |-> recon_wr_bank == bank);

  // Each reconstruction bank has one port
  a_recon_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) (recon_wr & recon_rd) == '0);

  // Track the luma and chroma lines of the unit that rows have been placed in. The first row of
  // a top macroblock starts a unit, because the control word only changes after the pulse.
  logic [31:0] luma_placed;
  logic [15:0] chroma_placed;
  logic [4:0] luma_line;
  logic [3:0] chroma_line;
  logic chroma_row;
  logic unit_row;

  assign chroma_row  = placed_row[4];
  assign luma_line   = field_mb ? {placed_row[3:0], bottom} : {bottom, placed_row[3:0]};
  assign chroma_line = field_mb ? {placed_row[2:0], bottom} : {bottom, placed_row[2:0]};
  assign unit_row    = row_valid && placed_row == '0 && !bottom;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_placed   <= '0;
      chroma_placed <= '0;
    end else if (unit_row) begin
      luma_placed   <= 32'(1) << luma_line;
      chroma_placed <= '0;
    end else if (row_valid && !chroma_row) begin
      luma_placed[luma_line] <= 1'b1;
    end else if (row_valid) begin
      chroma_placed[chroma_line] <= 1'b1;
    end
  end

  // Rows of one unit never land on the same line, so every line of a pair is placed once
  a_line_placed_once :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !unit_row |->
    (chroma_row ? !chroma_placed[chroma_line] : !luma_placed[luma_line]));

  a_unit_lines_placed :
  assert property (@(posedge clk) disable iff (!rst_n) write_start && unit_end |->
    (mbaff ? (&luma_placed && &chroma_placed) :
     (&luma_placed[15:0] && &chroma_placed[7:0])));

  // A segment is gathered only after its rows are in the window: luma row r
  // is there two cycles after its read, and chroma rows follow the luma rows
  a_rows_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) gather_valid && loading |->
    (segment.chroma ? 1'b0 : segment.vertical ? (row_index >= 5'(4 * segment.group + 5)) :
     (row_index >= 5'd17)));

endmodule

bind ntv_dbf ntv_dbf_check u_dbf_check (
    .clk(clk),
    .rst_n(rst_n),
    .pulse(sync.dbf_pulse),
    .ready(sync.dbf_ready),
    .step_valid(sync.step_valid[6]),
    .step_ctrl(sync.step_ctrl[6]),
    .ctrl_copy(ctrl),
    .motion_valid(motion.valid),
    .motion_ready(motion.ready),
    .motion(motion.motion),
    .mb_start(mb_start),
    .motion_count(motion_count),
    .req_valid(pix_wr.req_valid),
    .req_ready(pix_wr.req_ready),
    .req_addr(pix_wr.req_addr),
    .req_last(pix_wr.req_last),
    .outstanding(outstanding),
    .rsp_valid(pix_wr.rsp_valid),
    .picdone(picdone.valid),
    .pic_open(pic_open),
    .pic_start(sync.pic_start),
    .write_idle(write_idle),
    .picdone_aborted(picdone.info.aborted),
    .picdone_timeout(picdone.info.timeout),
    .line_rd_en(line_rd_en),
    .line_wr_en(line_wr_en),
    .bank(bank),
    .recon_wr_en(recon.wr_en),
    .recon_wr_bank(recon.wr_bank),
    .recon_wr(recon_wr),
    .recon_rd({row_rd_en && !bank, row_rd_en && bank}),
    .loading(loading),
    .row_index(row_index),
    .gather_valid(gather_valid),
    .write_start(filter_end),
    .writing(writing),
    .segment(gather_segment),
    .mbaff(mbaff),
    .field_mb(field_mb),
    .bottom(bottom),
    .unit_end(unit_end),
    .row_valid(row_valid),
    .placed_row(row_index_q)
);
