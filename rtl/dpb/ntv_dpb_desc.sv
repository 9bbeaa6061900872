// Picture descriptor writes
module ntv_dpb_desc
  import ntv_pkg::*;
  import ntv_dpb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input dpb_state_e state,
    input logic table_fresh,
    input ctx_t ctx,
    input job_t job,
    input ctx_entry_t centry,
    input slice_ctl_t pic,
    input logic pic_second,
    input logic [SLOT_W-1:0] pic_slot,
    input serial_t pic_serial,
    input dpb_entry_t entry,
    ntv_mem_wr_if.client desc_wr,

    // Context under a fence: a write not yet offered is skipped
    input  logic fence_own,
    output logic skipped,

    // First and last beat taken, and responses
    output logic first_sent,
    output logic sent,
    output logic done,
    output ctx_t done_ctx,
    output logic [SLOT_W-1:0] done_slot,

    // Picture registers of the missing field of the context's unpaired first field
    input  ctx_state_t cs,
    output slice_ctl_t fill_pic
);

  // Keep the geometry of each first field when it is marked
  logic geom_wr;
  field_geom_t geom_wr_data;
  field_geom_t geom;

  assign geom_wr = (state == M_MARK) && table_fresh && pic.field_pic && !pic_second;
  assign geom_wr_data = '{
          mbaff: pic.seq.mbaff,
          chroma_format: pic.seq.chroma_format,
          width_mbs: pic.seq.width_mbs,
          height_mbs: pic.seq.height_mbs,
          crop_left: pic.seq.crop_left,
          crop_right: pic.seq.crop_right,
          crop_top: pic.seq.crop_top,
          crop_bottom: pic.seq.crop_bottom,
          slot_bytes_needed: pic.seq.slot_bytes_needed
      };

  ntv_ram_sp #(
      .WIDTH($bits(field_geom_t)),
      .DEPTH(NUM_CTX)
  ) u_field_geom (
      .clk(clk),
      .en(geom_wr || (state == M_FILL)),
      .wr(geom_wr),
      .addr(ctx),
      .wr_data(geom_wr_data),
      .rd_data(geom)
  );

  // Build the missing field of a first field from the geometry read in M_FILL
  always_comb begin
    fill_pic = '0;
    fill_pic.field_pic = 1'b1;
    fill_pic.bottom_field = !cs.field_bottom;
    fill_pic.nal_ref_idc = {1'b0, cs.field_ref};
    fill_pic.frame_num = cs.field_frame_num;
    fill_pic.seq.mbaff = geom.mbaff;
    fill_pic.seq.chroma_format = geom.chroma_format;
    fill_pic.seq.width_mbs = geom.width_mbs;
    fill_pic.seq.height_mbs = geom.height_mbs;
    fill_pic.seq.crop_left = geom.crop_left;
    fill_pic.seq.crop_right = geom.crop_right;
    fill_pic.seq.crop_top = geom.crop_top;
    fill_pic.seq.crop_bottom = geom.crop_bottom;
    fill_pic.seq.slot_bytes_needed = geom.slot_bytes_needed;
  end

  // Take the entry, which holds both fields of a pair and the POC after MMCO 5 (H.264 8.2.1)
  pic_desc_t desc;
  always_comb begin
    desc = '0;
    desc.errmb = 32'(entry.errmb);
    desc.poc = frame_poc(entry.poc_top, entry.poc_bottom);
    desc.crop_left = pic.seq.crop_left;
    desc.crop_right = pic.seq.crop_right;
    desc.crop_top = pic.seq.crop_top;
    desc.crop_bottom = pic.seq.crop_bottom;
    desc.width = {3'd0, pic.seq.width_mbs, 4'd0};
    desc.height = {4'd0, pic.seq.height_mbs, 4'd0};
    desc.chroma_format = 8'(pic.seq.chroma_format);
    desc.structure = entry.structure;
    desc.serial = pic_serial;
  end

  // A descriptor write starts only with room to track its response. The picture of a context under a
  // fence is dropped without its descriptor, unless the write is already offered.
  logic fifo_in_ready;
  logic offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
    end else begin
      offered <= (state == M_DESC0) && desc_wr.req_valid && !desc_wr.req_ready;
    end
  end

  assign skipped = (state == M_DESC0) && fence_own && !offered;
  assign desc_wr.req_valid = ((state == M_DESC0) && fifo_in_ready && !skipped) || (state == M_DESC1);
  assign desc_wr.req_addr = centry.dpb_base + addr_t'(32'(pic_slot) * centry.slot_bytes) +
      addr_t'(pic.seq.slot_bytes_needed) - addr_t'(DESC_BYTES);
  assign desc_wr.req_ctx = ctx;
  assign desc_wr.req_job = job;
  assign desc_wr.req_data = (state == M_DESC0) ? beat_t'(desc) : '0;
  assign desc_wr.req_strb = '1;
  assign desc_wr.req_last = (state == M_DESC1);
  assign first_sent = (state == M_DESC0) && desc_wr.req_valid && desc_wr.req_ready;
  assign sent = (state == M_DESC1) && desc_wr.req_ready;

  // Descriptor writes waiting for their response
  logic fifo_out_valid;
  logic [2:0] fifo_count;

  ntv_fifo #(
      .WIDTH(CTX_W + SLOT_W),
      .DEPTH(4)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sent),
      .in_ready(fifo_in_ready),
      .in_data({ctx, pic_slot}),
      .out_valid(fifo_out_valid),
      .out_ready(desc_wr.rsp_valid),
      .out_data({done_ctx, done_slot}),
      .count(fifo_count)
  );

  assign done = desc_wr.rsp_valid && fifo_out_valid;

  // Fields the descriptor does not carry
  logic unused;
  assign unused = ^{fifo_count, pic, centry, entry, cs};

endmodule
