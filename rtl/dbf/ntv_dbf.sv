// Deblocking filter
module ntv_dbf
  import ntv_pkg::*;
  import ntv_dbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.dbf sync,
    ntv_recbc_if.sink recbc,
    ntv_mbbuf_if.consumer recon,
    ntv_motion_if.sink motion,
    ntv_mem_wr_if.client pix_wr,
    ntv_picdone_if.source picdone,
    ntv_ctxtab_if.user ctxtab
);

  localparam int unsigned DBF_STEP = 6;
  localparam int unsigned MB_ROWS = 24;
  localparam int unsigned LOAD_LEAD = 14;

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOAD,
    S_BS,
    S_FILTER,
    S_WRITE,
    S_LINE_PREV,
    S_LINE_CUR,
    S_DRAIN,
    S_DONE
  } state_e;

  state_e state;
  logic ready_q;
  logic bank;
  logic pic_open;
  logic aborted;
  logic timeout;

  // Picture
  pic_rec_t pic;
  addr_t dpb_base;
  logic [31:0] slot_bytes;
  addr_t slot_base;
  addr_t emap_base;
  logic [MB_POS_W-1:0] page_cols;
  logic [31:0] errmb;
  logic [MB_COLS_W-1:0] width_mbs;
  logic mbaff;
  logic field_pic;
  logic bottom_field;
  layout_e layout;

  // Slice facts by slot
  slice_rec_t slice_word;
  mb_addr_t [SLICE_SLOTS-1:0] slice_first_mb;
  logic [SLICE_SLOTS-1:0][1:0] slice_disable;
  logic signed [SLICE_SLOTS-1:0][3:0] slice_alpha;
  logic signed [SLICE_SLOTS-1:0][3:0] slice_beta;
  logic signed [SLICE_SLOTS-1:0][4:0] slice_cb_offset;
  logic signed [SLICE_SLOTS-1:0][4:0] slice_cr_offset;

  // Current macroblock and its unit (an MBAFF pair, otherwise the macroblock)
  mb_ctrl_t ctrl;
  mb_rec_t rec;
  logic [MB_POS_W-1:0] mb_x;
  logic [MB_POS_W-1:0] unit_y;
  logic [MB_POS_W-1:0] unit_rows;
  logic last_col;
  logic last_unit_row;
  logic unit_first;
  logic unit_end;
  logic field_mb;
  logic field_lines;
  logic bottom;
  logic unit_field;
  logic cur_intra;
  logic cur_conceal;
  qp_t cur_qp;
  mb_addr_t emap_index;

  // Reconstruction rows from ntv_intra
  logic row_rd_en;
  logic [4:0] row_index;
  logic [4:0] row_index_q;
  logic loading;
  logic row_valid;
  logic [127:0] row_data;
  logic mb_start;
  logic [3:0] motion_count;
  bs_block_t [15:0] cur_blocks;

  // Windows and line buffer
  logic [WIN_ROWS-1:0][WIN_COLS-1:0][7:0] win;
  logic [1:0][WINC_ROWS-1:0][WINC_COLS-1:0][7:0] winc;
  logic [31:0][11:0][7:0] left_luma;
  logic [1:0][15:0][3:0][7:0] left_chroma;
  logic line_rd_en;
  logic line_wr_left;
  logic line_wr_cur;
  logic line_wr_en;
  logic [MB_POS_W-1:0] line_wr_addr;

  // Neighbor facts
  edge_info_t [1:0] left_info;
  edge_info_t [1:0] left_bottom_info;
  logic left_field;
  edge_info_t [1:0] cur_bottom_info;
  edge_info_t [1:0] above_info;
  logic above_field;
  edge_info_t [1:0] top_info;
  logic left_exists;
  logic top_exists;
  logic left_mixed;
  logic top_mixed;
  logic double_top;
  logic [15:0] left_edge;
  logic [1:0] top_edge;

  // Boundary strength and filter pipeline
  logic [15:0][2:0] bs_left;
  logic [3:0][3:0][2:0] bs_v;
  logic [1:0][3:0][2:0] bs_top;
  logic [3:0][3:0][2:0] bs_h;
  logic [5:0] segment;
  logic [5:0] segment_count;
  segment_t gather_segment;
  logic gather_valid;
  logic [3:0][7:0][7:0] gather_lines;
  logic [3:0][2:0] gather_bs;
  logic [3:0][7:0] gather_alpha;
  logic [3:0][4:0] gather_beta;
  index_t [3:0] gather_index_a;
  segment_t [1:0] tag;
  logic [1:0] tag_valid;
  logic [3:0][7:0][7:0] filtered;
  logic filter_end;

  // Write-back
  logic [63:0] needed_mask;
  logic [1:0] emap_flush;
  logic writing;
  logic write_idle;
  logic [5:0] outstanding;

  assign sync.dbf_ready = ready_q && rst_n;

  // Copy the step control on the pulse from the step before. It holds what step 6 holds from the
  // next cycle on, so the deep logic starts from a local register and not from the port.
  always_ff @(posedge clk) begin
    if (sync.dbf_pulse) begin
      ctrl <= sync.step_ctrl[DBF_STEP-1];
    end
  end

  assign rec = ctrl.rec;
  assign mb_x = rec.mb_x;
  assign width_mbs = pic.width_mbs;
  assign mbaff = pic.mbaff && pic.structure == FIELD_FRAME;
  assign field_pic = pic.structure != FIELD_FRAME;
  assign bottom_field = pic.structure == FIELD_BOTTOM;
  assign layout = mbaff ? LAYOUT_PAIR : ((pic.frame_mbs_only || field_pic) ? LAYOUT_FRAME : LAYOUT_PARITY);

  // Unit of the macroblock
  assign bottom = mbaff && rec.mb_y[0];
  assign unit_y = mbaff ? rec.mb_y >> 1 : rec.mb_y;
  assign unit_rows = (mbaff || field_pic) ? pic.height_mbs >> 1 : pic.height_mbs;
  assign unit_first = !bottom;
  assign unit_end = !mbaff || bottom;
  assign last_col = (MB_COLS_W)'(mb_x) + 1'b1 == width_mbs;
  assign last_unit_row = unit_y + 1'b1 == unit_rows;
  assign left_exists = mb_x != '0;
  assign top_exists = unit_y != '0;

  // Take the kind of a pair from its top macroblock. A concealed top macroblock makes a frame
  // pair, and a concealed bottom macroblock under a field one fills the odd lines, so a mixed
  // pair still has every line placed exactly once.
  assign cur_conceal = ctrl.conceal != CONCEAL_NONE || rec.emap == EMAP_CONCEALED;
  assign field_mb = mbaff && (bottom ? unit_field : rec.field && !cur_conceal);
  assign field_lines = field_pic || field_mb;
  assign cur_intra = rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16, MB_IPCM};
  assign cur_qp = rec.mb_class == MB_IPCM ? '0 : rec.qp;

  // Slice facts
  assign slice_word = slice_rec_t'(recbc.data);

  always_ff @(posedge clk) begin
    if (rst_n && recbc.valid && recbc.kind == BC_SLICE && recbc.index == '0) begin
      slice_first_mb[recbc.slice_slot] <= slice_word.first_mb;
      slice_disable[recbc.slice_slot] <= slice_word.disable_deblocking;
      slice_alpha[recbc.slice_slot] <= slice_word.alpha_offset_div2;
      slice_beta[recbc.slice_slot] <= slice_word.beta_offset_div2;
      slice_cb_offset[recbc.slice_slot] <= slice_word.chroma_qp_offset;
      slice_cr_offset[recbc.slice_slot] <= slice_word.second_chroma_qp_offset;
    end
  end

  // Motion and reference pictures
  assign mb_start = state == S_IDLE && sync.dbf_pulse && sync.step_valid[DBF_STEP-1];

  ntv_dbf_motion u_motion (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sync.flush),
      .motion(motion),
      .recbc(recbc),
      .mb_start(mb_start),
      .lookup_en(state == S_LOAD && row_index < 5'd8),
      .lookup(row_index[2:0]),
      .slice_slot(ctrl.slice_slot),
      .field_mb(field_mb),
      .bottom(bottom),
      .cur_intra(cur_intra),
      .cur_blocks(cur_blocks),
      .motion_count(motion_count)
  );

  // Reconstruction rows, bank written during the previous step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank <= 1'b0;
    end else if (sync.dbf_pulse) begin
      bank <= !bank;
    end
  end

  // One single-port bank per step parity, sized to the 24 rows of a macroblock. Reconstruction
  // writes the bank of the current step and this stage reads the other, and the last row write
  // of a step lands before the stage reports ready, so a bank never sees both in one cycle.
  logic [1:0] recon_wr;
  logic [1:0] recon_en;
  logic [1:0][127:0] recon_rd_data;
  logic row_bank;

  for (genvar index = 0; index < 2; index++) begin : g_recon
    assign recon_wr[index] = recon.wr_en && rst_n && (recon.wr_bank == 1'(index));
    assign recon_en[index] = recon_wr[index] || (row_rd_en && (bank != 1'(index)));

    ntv_ram_sp #(
        .WIDTH(128),
        .DEPTH(MB_ROWS)
    ) u_recon_ram (
        .clk(clk),
        .en(recon_en[index]),
        .wr(recon_wr[index]),
        .addr(recon_wr[index] ? recon.wr_addr : row_index),
        .wr_data(recon.wr_data),
        .rd_data(recon_rd_data[index])
    );
  end

  // Steer the bank that was read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_bank <= 1'b0;
    end else if (row_rd_en) begin
      row_bank <= !bank;
    end
  end

  assign row_data = recon_rd_data[row_bank];

  // Picture start: slot address, page columns and error map base
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic <= '0;
    end else if (sync.pic_start) begin
      pic <= sync.pic;
    end
  end

  assign dpb_base   = ctxtab.entry[pic.ctx].dpb_base;
  assign slot_bytes = ctxtab.entry[pic.ctx].slot_bytes;

  always_ff @(posedge clk) begin
    logic [MB_POS_W-1:0] page_rows;
    page_cols <= MB_POS_W'((pic.width_mbs + 1'b1) >> 1);
    page_rows = MB_POS_W'((pic.height_mbs + 1'b1) >> 1);
    slot_base <= dpb_base + addr_t'(pic.slot) * addr_t'(slot_bytes);
    emap_base <= slot_base + (addr_t'(page_cols) * addr_t'(page_rows) << 11);
  end

  // Sequence one macroblock
  assign segment_count = double_top ? 6'(SEGMENTS_DOUBLE) : 6'(SEGMENTS_FRAME);
  assign filter_end = state == S_FILTER && segment == segment_count + 6'd2;

  // Report each started picture once. A flush with no picture open, before the first picture
  // start or after the report, leaves the stage idle, so no report names an older picture.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_open <= 1'b0;
    end else if (sync.pic_start) begin
      pic_open <= 1'b1;
    end else if (state == S_DONE) begin
      pic_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= S_IDLE;
      ready_q <= 1'b0;
      segment <= '0;
      aborted <= 1'b0;
      timeout <= 1'b0;
      errmb   <= '0;
    end else if (sync.flush && (pic_open || sync.pic_start) && state != S_DRAIN && state != S_DONE) begin
      state   <= S_DRAIN;
      ready_q <= 1'b0;
      aborted <= 1'b1;
      timeout <= sync.flush_timeout;
      if (sync.pic_start) begin
        errmb <= '0;
      end
    end else begin
      case (state)
        S_IDLE: begin
          ready_q <= 1'b1;
          if (sync.pic_start) begin
            errmb   <= '0;
            aborted <= 1'b0;
            timeout <= 1'b0;
          end
          if (sync.dbf_pulse && sync.step_valid[DBF_STEP-1]) begin
            state   <= S_LOAD;
            ready_q <= 1'b0;
          end
        end
        S_LOAD: begin
          if (row_index == 5'(LOAD_LEAD - 1)) begin
            state <= S_BS;
          end
        end
        S_BS: begin
          state   <= S_FILTER;
          segment <= '0;
        end
        S_FILTER: begin
          segment <= segment + 1'b1;
          if (filter_end) begin
            if (rec.emap == EMAP_CONCEALED) begin
              errmb <= errmb + 1'b1;
            end
            if (needed_mask != '0) begin
              state <= S_WRITE;
            end else if (unit_end) begin
              state <= S_LINE_PREV;
            end else begin
              state   <= S_IDLE;
              ready_q <= 1'b1;
            end
          end
        end
        S_WRITE: begin
          if (!writing && unit_end) begin
            state <= S_LINE_PREV;
          end else if (!writing) begin
            state   <= S_IDLE;
            ready_q <= 1'b1;
          end
        end
        S_LINE_PREV: begin
          state <= S_LINE_CUR;
        end
        S_LINE_CUR: begin
          if (ctrl.last_in_pic) begin
            state <= S_DRAIN;
          end else begin
            state   <= S_IDLE;
            ready_q <= 1'b1;
          end
        end
        S_DRAIN: begin
          if (write_idle) begin
            state <= S_DONE;
          end
        end
        S_DONE: begin
          state   <= S_IDLE;
          ready_q <= 1'b1;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Picture done once every write has its response
  assign picdone.valid = state == S_DONE;
  assign picdone.info = '{
          ctx: pic.ctx,
          job: pic.job,
          slot: pic.slot,
          serial: pic.serial,
          errmb: errmb,
          aborted: aborted,
          timeout: timeout
      };

  // Load rows, then the top line and the left columns. Filtering starts while
  // the last rows load, because every segment is gathered after its rows arrive.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading   <= 1'b0;
      row_index <= '0;
    end else if (sync.flush) begin
      loading <= 1'b0;
    end else if (mb_start) begin
      loading   <= 1'b1;
      row_index <= '0;
    end else if (loading) begin
      if (row_index == 5'(MB_ROWS)) begin
        loading <= 1'b0;
      end else begin
        row_index <= row_index + 1'b1;
      end
    end
  end

  assign row_rd_en  = loading && row_index < 5'(MB_ROWS);
  assign line_rd_en = state == S_LOAD && row_index == '0 && unit_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= row_rd_en;
    end
    row_index_q <= row_index;
  end

  // Neighbor facts and the edges they allow
  ntv_dbf_edges u_edges (
      .clk(clk),
      .capture_unit(state == S_LOAD && unit_first),
      .capture_mb(filter_end),
      .shift(state == S_LINE_CUR),
      .mbaff(mbaff),
      .field_mb(field_mb),
      .bottom(bottom),
      .mb_addr(rec.mb_addr),
      .width_mbs(width_mbs),
      .first_mb(slice_first_mb[ctrl.slice_slot]),
      .disable_idc(slice_disable[ctrl.slice_slot]),
      .left_exists(left_exists),
      .top_exists(top_exists),
      .cur_blocks(cur_blocks),
      .nonzero(rec.nonzero),
      .cur_intra(cur_intra),
      .cur_conceal(cur_conceal),
      .cur_qp(cur_qp),
      .above_info(above_info),
      .above_field(above_field),
      .unit_field(unit_field),
      .left_info(left_info),
      .left_bottom_info(left_bottom_info),
      .left_field(left_field),
      .cur_bottom_info(cur_bottom_info),
      .top_info(top_info),
      .left_mixed(left_mixed),
      .top_mixed(top_mixed),
      .double_top(double_top),
      .left_edge(left_edge),
      .top_edge(top_edge)
  );

  // Boundary strength of every luma edge segment
  ntv_dbf_bs u_bs (
      .clk(clk),
      .start(state == S_BS),
      .cur_blocks(cur_blocks),
      .nonzero(rec.nonzero),
      .cur_intra(cur_intra),
      .field_mb(field_mb),
      .field_lines(field_lines),
      .bottom(bottom),
      .transform_8x8(rec.transform_8x8),
      .internal_edges(slice_disable[ctrl.slice_slot] != 2'd1),
      .left_info(left_info),
      .left_mixed(left_mixed),
      .left_edge(left_edge),
      .top_info(top_info),
      .top_mixed(top_mixed),
      .top_edge(top_edge),
      .bs_left(bs_left),
      .bs_v(bs_v),
      .bs_top(bs_top),
      .bs_h(bs_h)
  );

  // Gather one segment of four lines
  assign gather_valid   = state == S_FILTER && segment < segment_count;
  assign gather_segment = segment_of(segment, double_top);

  ntv_dbf_gather u_gather (
      .segment(gather_segment),
      .field_mb(field_mb),
      .bottom(bottom),
      .left_mixed(left_mixed),
      .win(win),
      .winc(winc),
      .bs_left(bs_left),
      .bs_v(bs_v),
      .bs_top(bs_top),
      .bs_h(bs_h),
      .monochrome(pic.chroma_format == 2'd0),
      .cur_qp(cur_qp),
      .left_qp({left_info[1].qp, left_info[0].qp}),
      .top_qp({top_info[1].qp, top_info[0].qp}),
      .cb_offset(slice_cb_offset[ctrl.slice_slot]),
      .cr_offset(slice_cr_offset[ctrl.slice_slot]),
      .alpha_offset(slice_alpha[ctrl.slice_slot]),
      .beta_offset(slice_beta[ctrl.slice_slot]),
      .lines(gather_lines),
      .line_bs(gather_bs),
      .alpha(gather_alpha),
      .beta(gather_beta),
      .index_a(gather_index_a)
  );

  ntv_dbf_filter u_filter (
      .clk(clk),
      .in_valid(gather_valid),
      .in_chroma(gather_segment.chroma),
      .in_lines(gather_lines),
      .in_bs(gather_bs),
      .in_alpha(gather_alpha),
      .in_beta(gather_beta),
      .in_index_a(gather_index_a),
      .out_lines(filtered)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[0], gather_valid};
    end
    tag <= {tag[0], gather_segment};
  end

  // Samples of the unit, its left neighbor and the unit above
  assign line_wr_left = state == S_LINE_PREV && left_exists && !last_unit_row;
  assign line_wr_cur  = state == S_LINE_CUR && last_col && !last_unit_row;
  assign line_wr_en   = line_wr_left || line_wr_cur;
  assign line_wr_addr = line_wr_left ? mb_x - 1'b1 : mb_x;

  ntv_dbf_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .field_mb(field_mb),
      .bottom(bottom),
      .pair_unit(mbaff),
      .row_valid(row_valid),
      .row_index(row_index_q),
      .row_data(row_data),
      .line_rd_en(line_rd_en),
      .line_rd_addr(mb_x),
      .line_wr_left(line_wr_left),
      .line_wr_cur(line_wr_cur),
      .line_wr_addr(line_wr_addr),
      .left_bottom_info(left_bottom_info),
      .left_field(left_field),
      .cur_bottom_info(cur_bottom_info),
      .cur_field(mbaff && unit_field),
      .scatter_valid(tag_valid[1]),
      .scatter_segment(tag[1]),
      .filtered(filtered),
      .shift(state == S_LINE_CUR),
      .above_info(above_info),
      .above_field(above_field),
      .win(win),
      .winc(winc),
      .left_luma(left_luma),
      .left_chroma(left_chroma)
  );

  // Error map byte of the macroblock. A field macroblock row y of a field
  // picture takes frame macroblock row 2y + parity, so the two fields fill
  // the map once, and an MBAFF pair fills two rows.
  always_comb begin
    if (mbaff) begin
      emap_index = rec.mb_addr - mb_addr_t'(bottom) - mb_addr_t'(mb_x) + (bottom ? mb_addr_t'(width_mbs) : '0);
    end else if (field_pic) begin
      emap_index = (rec.mb_addr << 1) - mb_addr_t'(mb_x) + (bottom_field ? mb_addr_t'(width_mbs) : '0);
    end else begin
      emap_index = rec.mb_addr;
    end
  end

  // Flush a collector when its next byte falls in another chunk
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      mb_addr_t index;
      mb_addr_t next;
      index = (mbaff && c == 0) ? emap_index - mb_addr_t'(width_mbs) : emap_index;
      if ((mbaff || field_pic) && last_col) begin
        next = index + mb_addr_t'(width_mbs) + 1'b1;
      end else begin
        next = index + 1'b1;
      end
      emap_flush[c] = ctrl.last_in_pic || (next ^ index) >= mb_addr_t'(64);
    end
  end

  // Bursts of the unit: blocks of the unit above that were pending, blocks of
  // the left unit, and blocks of this one at the end of a row. The top frame
  // macroblock of a pair already finishes the pair above and the upper half
  // of the left pair, so it writes them and the bottom macroblock does not.
  always_comb begin
    logic early;
    logic late;
    early = mbaff && !field_mb && !bottom;
    late = mbaff && bottom && !unit_field;
    needed_mask = '0;
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < 8; b++) begin
        logic exists;
        logic pending;
        logic upper;
        exists = block_exists(layout, c[0], 3'(b));
        pending = block_pending(layout, c[0], 3'(b));
        upper = c == 0 ? !b[1] : !b[0];
        needed_mask[{
          2'(FROM_TOP), c[0], 3'(b)
        }] = exists && pending && top_exists && (early || (unit_end && !late));
        needed_mask[{
          2'(FROM_LEFT), c[0], 3'(b)
        }] = exists && left_exists && (!pending || last_unit_row) &&
            (early ? upper : unit_end && !(late && upper));
        needed_mask[{
          2'(FROM_CUR), c[0], 3'(b)
        }] = exists && last_col && (!pending || last_unit_row) && unit_end;
      end
    end
    needed_mask[{2'(FROM_EMAP), 4'd0}] = unit_end && emap_flush[0];
    needed_mask[{2'(FROM_EMAP), 4'd1}] = mbaff && unit_end && emap_flush[1];
  end

  ntv_dbf_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .pic_start(sync.pic_start),
      .flush(sync.flush),
      .aborted(aborted),
      .start(filter_end),
      .needed(needed_mask),
      .collect(filter_end),
      .collect_row(bottom),
      .collect_index(emap_index),
      .collect_value(rec.emap),
      .layout(layout),
      .field_pic(field_pic),
      .bottom_field(bottom_field),
      .unit_x(mb_x),
      .unit_y(unit_y),
      .slot_base(slot_base),
      .emap_base(emap_base),
      .page_cols(page_cols),
      .win(win),
      .winc(winc),
      .left_luma(left_luma),
      .left_chroma(left_chroma),
      .ctx(pic.ctx),
      .job(pic.job),
      .pix_wr(pix_wr),
      .writing(writing),
      .idle(write_idle),
      .outstanding(outstanding)
  );

  // Fields this stage does not use
  logic unused;
  assign unused = ^{ctrl, rec, slice_word, sync.pic, pic, ctxtab.cpl_base, ctxtab.cpl_bytes, motion_count, line_wr_en,
                    bs_v[0], bs_h[0], outstanding};

endmodule
