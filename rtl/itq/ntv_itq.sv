// Inverse transform and quantization
module ntv_itq
  import ntv_pkg::*;
  import ntv_itq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_sync_if.itq sync,
    ntv_recbc_if.sink recbc,
    ntv_mbbuf_if.producer resid
);

  // Coefficient words of up to five macroblocks: the one being broadcast and steps 0 to 3
  localparam int unsigned RING_DEPTH = 256;
  localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH);
  localparam int unsigned QUAD_WORDS = 4;
  localparam int unsigned QUAD_W = $clog2(RING_DEPTH / QUAD_WORDS);
  localparam int unsigned OFFSET_W = RING_PTR_W + 1;
  localparam int unsigned MB_WORDS_W = 6;
  localparam int unsigned SCALING_ADDR_W = SLICE_SLOT_W + 3;
  localparam int unsigned ITQ_STEP = 3;
  localparam int unsigned RESID_ROWS = 24;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned LANES = 2 * COEF_PAIRS_PER_WORD;
  localparam int unsigned BLOCK_IDS = 28;
  localparam int unsigned BLOCK_DEPTH = 32;
  localparam int unsigned BLOCK_ADDR_W = $clog2(BLOCK_DEPTH);
  localparam int unsigned FETCHES = 24;
  localparam logic [5:0] LUMA_DC_ID = 6'd16;
  localparam logic [5:0] CB_DC_ID = 6'd17;
  localparam logic [5:0] CR_DC_ID = 6'd18;

  typedef enum logic [1:0] {
    S_IDLE,
    S_LOAD,
    S_XFORM
  } state_e;

  typedef logic [MB_WORDS_W-1:0] mb_words_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [BLOCK_ADDR_W-1:0] block_addr_t;

  state_e state;
  logic ready_q;
  logic bank;

  // Slice parameters by slot
  slice_rec_t slice_word;
  logic signed [SLICE_SLOTS-1:0][4:0] cb_offset;
  logic signed [SLICE_SLOTS-1:0][4:0] cr_offset;

  // Coefficient ring
  logic coef_word;
  logic [RING_PTR_W-1:0] wr_ptr;
  logic [RING_PTR_W-1:0] rd_ptr;
  mb_words_t incoming_words;
  mb_words_t [ITQ_STEP:0] step_words;
  logic [QUAD_WORDS-1:0][AXI_DATA_W-1:0] stage;
  logic [QUAD_WORDS-1:0][AXI_DATA_W-1:0] quad_wr_data;
  logic [QUAD_WORDS-1:0][AXI_DATA_W-1:0] quad_rd_data;
  logic [QUAD_WORDS-1:0][AXI_DATA_W-1:0] quad_words;
  logic [1:0][AXI_DATA_W-1:0] half_words;
  logic quad_complete;
  logic quad_wr_en;
  logic write_pending;
  quad_t pending_quad;
  quad_t quad_addr;
  logic ring_rd_en;
  logic read_gap;
  logic wr_lap;
  logic rd_lap;
  logic rd_quad_lap;
  quad_t rd_quad;
  offset_t issue_offset;
  logic deliver;
  logic first_from_stage;
  offset_t first_offset;

  // Quad being unpacked
  logic quad_held;
  logic [QUAD_WORDS-1:0][AXI_DATA_W-1:0] held_words;
  offset_t held_offset;
  logic [QUAD_WORDS-1:0][AXI_DATA_W-1:0] source_words;
  offset_t source_offset;
  logic source_valid;
  logic half;
  offset_t half_offset;
  logic [1:0] word_valid;
  logic [LANES-1:0] lane_done;
  logic [LANES-1:0] lane_live;
  logic [LANES-1:0] lane_take;
  logic head_found;
  logic [5:0] head_block;
  logic half_finish;
  logic quad_finish;
  logic words_consumed;

  // Scaling store
  logic scaling_wr_en;
  logic [SCALING_ADDR_W-1:0] scaling_wr_addr;
  logic scaling_rd_en;
  logic [SCALING_ADDR_W-1:0] scaling_rd_addr;
  logic [AXI_DATA_W-1:0] scaling_rd_data;
  scaling_t scaling;

  // Macroblock parameters
  mb_ctrl_t ctrl;
  logic intra;
  logic intra16;
  logic transform_8x8;
  qp_t cb_qp;
  qp_t cr_qp;
  qp_div_t luma_div;
  qp_mod_t luma_mod;
  qp_div_t cb_div;
  qp_mod_t cb_mod;
  qp_div_t cr_div;
  qp_mod_t cr_mod;

  // Load sequencing
  mb_words_t load_count;
  mb_words_t load_issue;
  logic scaling_pending;
  logic [2:0] scaling_index;
  logic [2:0] scaling_index_q;
  logic load_done;

  coef_pair_t [LANES-1:0] pairs;

  // Block being gathered: one 4x4 entry, or the four entries of an 8x8 block
  logic gather_valid;
  logic gather_wide;
  logic [5:0] gather_block;
  coef_t [3:0][15:0] gather;
  coef_t [3:0][15:0] gather_next;
  logic run_wide;
  logic run_new;
  logic flush_now;
  logic [1:0] flush_entry;
  logic narrow_write;

  // Coefficient blocks by id: luma 0 to 15, luma DC 16, chroma DC 17 and 18, chroma AC 20 to 27
  logic block_wr;
  logic block_rd;
  block_addr_t block_addr;
  block_addr_t block_wr_addr;
  block_addr_t block_rd_addr;
  logic [15:0][COEF_W-1:0] block_wr_data;
  logic [15:0][COEF_W-1:0] block_rd_data;
  logic [BLOCK_DEPTH-1:0] block_written;
  logic fetch_written;
  coef_t [15:0] fetch_coef;
  coef_t [15:0] dc_luma;
  coef_t [3:0] dc_cb;
  coef_t [3:0] dc_cr;

  // Transform fetch: one block or 8x8 row pair per cycle
  logic [4:0] fetch;
  logic fetch_en;
  logic fetch_valid;
  logic [4:0] fetch_index;

  // DC transforms, then their scaled values from the 4x4 pipeline
  dq_t [15:0] luma_f;
  dq_t [3:0] cb_f;
  dq_t [3:0] cr_f;
  logic [1:0] pass;
  logic dc_issue;
  dq_t [15:0] dc_lanes;
  weight_t dc_weight;
  logic [TAG_W-1:0] dc_tag;
  dq_t dc_value;
  logic scaled_valid;
  logic [TAG_W-1:0] scaled_tag;
  core4_kind_e scaled_kind;
  dq_t [15:0] scaled;
  dq_t [15:0] luma_dc;
  dq_t [3:0] cb_dc;
  dq_t [3:0] cr_dc;

  // 4x4 path
  logic [4:0] issue4;
  logic issue4_valid;
  logic issue4_chroma;
  logic [2:0] chroma_item;
  logic [TAG_W-1:0] issue4_tag;
  coef_t [15:0] issue4_coef;
  weight_t [15:0] issue4_weight;
  qp_div_t issue4_div;
  qp_mod_t issue4_mod;
  logic issue4_has_dc;
  logic core4_in_valid;
  core4_kind_e core4_in_kind;
  logic [TAG_W-1:0] core4_in_tag;
  dq_t [15:0] core4_in_coef;
  weight_t [15:0] core4_in_weight;
  qp_div_t core4_in_div;
  qp_mod_t core4_in_mod;
  logic core4_valid;
  logic [TAG_W-1:0] core4_tag;
  res_t [15:0] core4_res;
  logic [4:0] luma4_retired;
  logic [3:0] chroma_retired;

  // 8x8 path
  logic [3:0] issue8;
  logic issue8_valid;
  logic [1:0] issue8_block;
  logic [1:0] issue8_pair;
  coef_t [1:0][7:0] issue8_coef;
  weight_t [1:0][7:0] issue8_weight;
  logic core8_valid;
  logic [1:0] core8_block;
  logic [1:0] core8_pair;
  res_t [1:0][7:0] core8_res;
  logic [5:0] col8_retired;

  // Residual and row writer
  res_t [15:0][15:0] res_luma;
  res_t [7:0][15:0] res_chroma;
  logic [4:0] write_row;
  logic [4:0] luma_rows_ready;
  logic [4:0] chroma_rows_ready;
  logic row_ready;

  assign sync.itq_ready = ready_q && rst_n;
  assign ctrl = sync.step_ctrl[ITQ_STEP];

  // Accept record words outside reset only
  assign coef_word = rst_n && recbc.valid && recbc.kind == BC_MB_COEF;
  assign scaling_wr_en = rst_n && recbc.valid && recbc.kind == BC_SLICE &&
      recbc.index >= 6'd1 && recbc.index <= 6'd7;
  assign scaling_wr_addr = {recbc.slice_slot, recbc.index[2:0]};

  // Keep chroma QP offsets by slot
  assign slice_word = slice_rec_t'(recbc.data);

  always_ff @(posedge clk) begin
    if (rst_n && recbc.valid && recbc.kind == BC_SLICE && recbc.index == '0) begin
      cb_offset[recbc.slice_slot] <= slice_word.chroma_qp_offset;
      cr_offset[recbc.slice_slot] <= slice_word.second_chroma_qp_offset;
    end
  end

  // One port: a broadcast slice word wins and the scaling read waits a cycle
  ntv_ram_sp #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SLICE_SLOTS * 8)
  ) u_scaling_ram (
      .clk(clk),
      .en(scaling_wr_en || scaling_rd_en),
      .wr(scaling_wr_en),
      .addr(scaling_wr_en ? scaling_wr_addr : scaling_rd_addr),
      .wr_data(recbc.data),
      .rd_data(scaling_rd_data)
  );

  // Gather four broadcast words into one quad of the one-port ring
  assign quad_complete = coef_word && wr_ptr[1:0] == 2'd3;

  always_ff @(posedge clk) begin
    if (coef_word) begin
      stage[wr_ptr[1:0]] <= recbc.data;
    end
  end

  // A read takes the port first; a quad that completes under it is written in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      write_pending <= 1'b0;
    end else begin
      write_pending <= quad_complete && ring_rd_en;
      if (quad_complete) begin
        pending_quad <= wr_ptr[RING_PTR_W-1:2];
      end
    end
  end

  assign quad_wr_en = write_pending || (quad_complete && !ring_rd_en);

  always_comb begin
    if (write_pending) begin
      quad_wr_data = stage;
    end else begin
      quad_wr_data = {recbc.data, stage[2], stage[1], stage[0]};
    end
  end

  always_comb begin
    if (ring_rd_en) begin
      quad_addr = rd_quad;
    end else if (write_pending) begin
      quad_addr = pending_quad;
    end else begin
      quad_addr = wr_ptr[RING_PTR_W-1:2];
    end
  end

  ntv_ram_sp #(
      .WIDTH(QUAD_WORDS * AXI_DATA_W),
      .DEPTH(RING_DEPTH / QUAD_WORDS)
  ) u_coef_ram (
      .clk(clk),
      .en(ring_rd_en || quad_wr_en),
      .wr(!ring_rd_en),
      .addr(quad_addr),
      .wr_data(quad_wr_data),
      .rd_data(quad_rd_data)
  );

  // Count words per macroblock and move the counts along with the steps
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      wr_ptr <= '0;
      wr_lap <= 1'b0;
      incoming_words <= '0;
      step_words <= '0;
    end else begin
      if (coef_word) begin
        {wr_lap, wr_ptr} <= {wr_lap, wr_ptr} + 1'b1;
      end
      if (sync.itq_pulse) begin
        incoming_words <= mb_words_t'(coef_word);
        step_words <= {step_words[ITQ_STEP-1:0], incoming_words};
      end else if (coef_word) begin
        incoming_words <= incoming_words + 1'b1;
      end
    end
  end

  // Sequence one macroblock
  assign words_consumed = issue_offset >= offset_t'(load_count) && !source_valid;
  assign load_done = words_consumed && !(gather_valid && gather_wide) &&
      load_issue >= mb_words_t'(SCALING_WORDS) && !scaling_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush) begin
      state <= S_IDLE;
      ready_q <= 1'b0;
      rd_ptr <= '0;
      rd_lap <= 1'b0;
      rd_quad_lap <= 1'b0;
      load_count <= '0;
      load_issue <= '0;
      issue_offset <= '0;
      rd_quad <= '0;
      read_gap <= 1'b0;
      deliver <= 1'b0;
      scaling_pending <= 1'b0;
    end else begin
      read_gap <= ring_rd_en;
      deliver <= ring_rd_en;
      scaling_pending <= scaling_rd_en;
      if (ring_rd_en) begin
        {rd_quad_lap, rd_quad} <= {rd_quad_lap, rd_quad} + 1'b1;
        issue_offset <= issue_offset + offset_t'(QUAD_WORDS);
      end
      case (state)
        S_IDLE: begin
          ready_q <= 1'b1;
          if (sync.itq_pulse && sync.step_valid[ITQ_STEP-1]) begin
            state <= S_LOAD;
            ready_q <= 1'b0;
            load_count <= step_words[ITQ_STEP-1];
            load_issue <= '0;
            rd_quad <= rd_ptr[RING_PTR_W-1:2];
            rd_quad_lap <= rd_lap;
            issue_offset <= -offset_t'(rd_ptr[1:0]);
          end
        end
        S_LOAD: begin
          if (scaling_rd_en) begin
            load_issue <= load_issue + 1'b1;
          end
          if (load_done) begin
            state <= S_XFORM;
            {rd_lap, rd_ptr} <= {rd_lap, rd_ptr} + (RING_PTR_W + 1)'(load_count);
          end
        end
        S_XFORM: begin
          if (resid.wr_en && resid.wr_addr == 5'(RESID_ROWS - 1)) begin
            state   <= S_IDLE;
            ready_q <= 1'b1;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Toggle the output bank on every pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank <= 1'b0;
    end else if (sync.itq_pulse) begin
      bank <= !bank;
    end
  end

  // Issue ring and scaling reads
  // Read the next quad in the last unpack cycle of the one before. A quad takes at least two
  // cycles, so a pending quad write always finds the port free.
  assign ring_rd_en = state == S_LOAD && issue_offset < offset_t'(load_count) && !read_gap &&
      (!source_valid || quad_finish);
  assign scaling_rd_en = state == S_LOAD && load_issue < mb_words_t'(SCALING_WORDS) && !scaling_wr_en;
  assign scaling_index = load_issue[2:0];
  assign scaling_rd_addr = {ctrl.slice_slot, scaling_index + 3'd1};

  always_ff @(posedge clk) begin
    scaling_index_q <= scaling_index;
  end

  // Capture scaling words
  always_ff @(posedge clk) begin
    if (scaling_pending) begin
      scaling[scaling_index_q] <= scaling_rd_data;
    end
  end

  // Derive QPs of the macroblock
  always_ff @(posedge clk) begin
    if (state == S_LOAD) begin
      intra <= ctrl.rec.mb_class inside {MB_I4X4, MB_I8X8, MB_I16X16};
      intra16 <= ctrl.rec.mb_class == MB_I16X16;
      transform_8x8 <= ctrl.rec.transform_8x8;
      cb_qp <= chroma_qp(ctrl.rec.qp, cb_offset[ctrl.slice_slot]);
      cr_qp <= chroma_qp(ctrl.rec.qp, cr_offset[ctrl.slice_slot]);
      luma_div <= qp_div6(ctrl.rec.qp);
      luma_mod <= qp_mod6(ctrl.rec.qp);
    end
  end

  assign cb_div = qp_div6(cb_qp);
  assign cb_mod = qp_mod6(cb_qp);
  assign cr_div = qp_div6(cr_qp);
  assign cr_mod = qp_mod6(cr_qp);

  // Take the quad from the ring, or from the stage while it is still being gathered
  always_ff @(posedge clk) begin
    if (ring_rd_en) begin
      first_from_stage <= {rd_quad_lap, rd_quad} == {wr_lap, wr_ptr[RING_PTR_W-1:2]};
      first_offset <= issue_offset;
    end
  end

  // Hold the quad after its first cycle, because the stage moves on
  assign quad_words = first_from_stage ? stage : quad_rd_data;
  assign source_valid = deliver || quad_held;
  assign source_words = deliver ? quad_words : held_words;
  assign source_offset = deliver ? first_offset : held_offset;

  always_ff @(posedge clk) begin
    if (deliver) begin
      held_words  <= quad_words;
      held_offset <= first_offset;
    end
  end

  // Present one half of the quad, eight pairs per word
  always_comb begin
    half_offset = source_offset + (half ? offset_t'(2) : offset_t'(0));
    if (half) begin
      half_words = {source_words[3], source_words[2]};
    end else begin
      half_words = {source_words[1], source_words[0]};
    end
    for (int w = 0; w < 2; w++) begin
      offset_t offset;
      offset = half_offset + offset_t'(w);
      word_valid[w] = offset >= 0 && offset < offset_t'(load_count);
    end
  end

  assign pairs = half_words;

  // Find the block of the first pair not yet taken; pairs past coef_count are padding
  always_comb begin
    head_found = 1'b0;
    head_block = '0;
    for (int p = 0; p < LANES; p++) begin
      logic [OFFSET_W+2:0] pair_index;
      pair_index = {half_offset, 3'b000} + (OFFSET_W + 3)'(p);
      lane_live[p] = source_valid && word_valid[p/COEF_PAIRS_PER_WORD] && !lane_done[p] &&
          pair_index < (OFFSET_W + 3)'(ctrl.rec.coef_count);
    end
    for (int p = LANES - 1; p >= 0; p--) begin
      if (lane_live[p]) begin
        head_found = 1'b1;
        head_block = pairs[p].block;
      end
    end
  end

  // Write a finished 8x8 block out one entry per cycle before the next block starts
  assign run_wide  = ctrl.rec.transform_8x8 && head_block < 6'd16;
  assign run_new   = !gather_valid || head_block != gather_block;
  assign flush_now = gather_valid && gather_wide && ((head_found && run_new) || words_consumed);

  // Take the pairs of the head block up to the first pair of another block
  always_comb begin
    logic open;
    open = !flush_now;
    lane_take = '0;
    for (int p = 0; p < LANES; p++) begin
      if (lane_live[p]) begin
        if (pairs[p].block != head_block) begin
          open = 1'b0;
        end
        lane_take[p] = open;
      end
    end
    half_finish = source_valid && !flush_now && (lane_live & ~lane_take) == '0;
    quad_finish = half_finish && half;
  end

  // Merge the taken pairs into the block being gathered
  always_comb begin
    gather_next = run_new ? '0 : gather;
    for (int p = 0; p < LANES; p++) begin
      if (lane_take[p]) begin
        if (run_wide) begin
          gather_next[pairs[p].position[5:4]][pairs[p].position[3:0]] = pairs[p].level;
        end else if (pairs[p].position[5:4] == 2'd0) begin
          gather_next[0][pairs[p].position[3:0]] = pairs[p].level;
        end
      end
    end
  end

  // A 4x4 block is written through on every cycle that takes its pairs
  assign narrow_write = |lane_take && !run_wide && head_block < 6'(BLOCK_IDS);

  always_comb begin
    if (flush_now) begin
      block_wr_addr = BLOCK_ADDR_W'(gather_block + 6'(flush_entry));
      block_wr_data = gather[flush_entry];
    end else begin
      block_wr_addr = BLOCK_ADDR_W'(head_block);
      block_wr_data = gather_next[0];
    end
  end

  // Step through halves, quads and the gathered block
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state != S_LOAD) begin
      quad_held <= 1'b0;
      half <= 1'b0;
      lane_done <= '0;
      gather_valid <= 1'b0;
      gather_wide <= 1'b0;
      flush_entry <= '0;
    end else begin
      if (deliver) begin
        quad_held <= 1'b1;
      end
      if (half_finish) begin
        lane_done <= '0;
        half <= !half;
        if (half) begin
          quad_held <= 1'b0;
        end
      end else begin
        lane_done <= lane_done | lane_take;
      end
      if (|lane_take) begin
        gather_valid <= 1'b1;
        gather_wide  <= run_wide;
      end
      if (flush_now) begin
        flush_entry <= flush_entry + 2'd1;
        if (flush_entry == 2'd3) begin
          gather_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|lane_take) begin
      gather <= gather_next;
      gather_block <= head_block;
    end
  end

  // Keep the DC blocks for the DC stage and mark every block written
  always_ff @(posedge clk) begin
    if (!rst_n || state == S_IDLE) begin
      block_written <= '0;
      dc_luma <= '0;
      dc_cb <= '0;
      dc_cr <= '0;
    end else begin
      if (block_wr) begin
        block_written[block_wr_addr] <= 1'b1;
      end
      if (narrow_write && head_block == LUMA_DC_ID) begin
        dc_luma <= gather_next[0];
      end
      if (narrow_write && head_block == CB_DC_ID) begin
        dc_cb <= gather_next[0][3:0];
      end
      if (narrow_write && head_block == CR_DC_ID) begin
        dc_cr <= gather_next[0][3:0];
      end
    end
  end

  // One port: blocks are written during the load and read during the transform
  assign block_wr   = narrow_write || flush_now;
  assign block_rd   = fetch_en;
  assign block_addr = block_wr ? block_wr_addr : block_rd_addr;

  ntv_ram_sp #(
      .WIDTH(16 * COEF_W),
      .DEPTH(BLOCK_DEPTH)
  ) u_block_ram (
      .clk(clk),
      .en(block_wr || block_rd),
      .wr(block_wr),
      .addr(block_addr),
      .wr_data(block_wr_data),
      .rd_data(block_rd_data)
  );

  // Fetch luma in raster stripes, or the 8x8 row pairs, then chroma Cb, Cb, Cr, Cr per stripe
  assign fetch_en = state == S_XFORM && pass >= 2'd2 && fetch < 5'(FETCHES);

  always_comb begin
    logic [2:0] item;
    item = 3'(fetch - 5'd16);
    if (fetch < 5'd16) begin
      if (transform_8x8) begin
        block_rd_addr = BLOCK_ADDR_W'(fetch[3:0]);
      end else begin
        block_rd_addr = BLOCK_ADDR_W'({fetch[3], fetch[1], fetch[2], fetch[0]});
      end
    end else begin
      block_rd_addr = BLOCK_ADDR_W'(6'd16 + {2'b00, item[1], !item[1], item[2], item[0]});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state != S_XFORM) begin
      fetch <= '0;
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= fetch_en;
      if (fetch_en) begin
        fetch <= fetch + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_en) begin
      fetch_index   <= fetch;
      fetch_written <= block_written[block_rd_addr];
    end
  end

  // Blocks without a written word are zero
  assign fetch_coef = fetch_written ? block_rd_data : '0;

  // Transform the DC blocks once the load is done
  ntv_itq_dc u_dc (
      .clk(clk),
      .start(load_done),
      .luma_coef(dc_luma),
      .cb_coef(dc_cb),
      .cr_coef(dc_cr),
      .luma_f(luma_f),
      .cb_f(cb_f),
      .cr_f(cr_f)
  );

  // Scale the luma, Cb and Cr DC blocks in the 4x4 pipeline in the first three cycles
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state != S_XFORM) begin
      pass <= '0;
    end else if (pass != 2'd3) begin
      pass <= pass + 2'd1;
    end
  end

  assign dc_issue = state == S_XFORM && pass != 2'd3;

  always_comb begin
    dc_lanes = '0;
    case (pass)
      2'd0: begin
        dc_lanes  = luma_f;
        dc_weight = weight_4x4(scaling, LIST_INTRA_Y, 4'd0);
      end
      2'd1: begin
        dc_lanes[3:0] = cb_f;
        dc_weight = weight_4x4(scaling, intra ? 1 : 4, 4'd0);
      end
      default: begin
        dc_lanes[3:0] = cr_f;
        dc_weight = weight_4x4(scaling, intra ? 2 : 5, 4'd0);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (scaled_valid) begin
      if (scaled_kind == KIND_LUMA_DC) begin
        luma_dc <= scaled;
      end else if (scaled_tag[4]) begin
        cr_dc <= scaled[3:0];
      end else begin
        cb_dc <= scaled[3:0];
      end
    end
  end

  // Supply the DC of a block when it reaches the rounding stage
  always_comb begin
    if (!dc_tag[5]) begin
      dc_value = luma_dc[dc_tag[3:0]];
    end else if (dc_tag[4]) begin
      dc_value = cr_dc[dc_tag[1:0]];
    end else begin
      dc_value = cb_dc[dc_tag[1:0]];
    end
  end

  // Issue 4x4 blocks: luma in raster stripes, then chroma Cb, Cb, Cr, Cr per stripe
  assign issue4_valid = fetch_valid && (!transform_8x8 || fetch_index >= 5'd16);
  assign issue4 = transform_8x8 ? fetch_index - 5'd16 : fetch_index;
  assign issue4_chroma = transform_8x8 || issue4 >= 5'd16;
  assign chroma_item = transform_8x8 ? issue4[2:0] : 3'(issue4 - 5'd16);

  always_comb begin
    logic [1:0] chroma_block;
    logic chroma_cr;
    chroma_block = {chroma_item[2], chroma_item[0]};
    chroma_cr = chroma_item[1];
    issue4_coef = fetch_coef;
    if (!issue4_chroma) begin
      issue4_tag = {2'b00, issue4[3:0]};
      for (int k = 0; k < 16; k++) begin
        issue4_weight[k] = weight_4x4(scaling, intra ? LIST_INTRA_Y : LIST_INTER_Y, 4'(k));
      end
      issue4_div = luma_div;
      issue4_mod = luma_mod;
      issue4_has_dc = intra16;
    end else begin
      issue4_tag = {1'b1, chroma_cr, 2'b00, chroma_block};
      for (int k = 0; k < 16; k++) begin
        issue4_weight[k] = weight_4x4(scaling, (intra ? 1 : 4) + (chroma_cr ? 1 : 0), 4'(k));
      end
      issue4_div = chroma_cr ? cr_div : cb_div;
      issue4_mod = chroma_cr ? cr_mod : cb_mod;
      issue4_has_dc = 1'b1;
    end
  end

  // Share the 4x4 pipeline between the DC blocks and the coefficient blocks
  always_comb begin
    core4_in_valid = dc_issue || issue4_valid;
    if (dc_issue) begin
      core4_in_kind = pass == 2'd0 ? KIND_LUMA_DC : KIND_CHROMA_DC;
      core4_in_tag = {1'b0, pass == 2'd2, 4'd0};
      core4_in_coef = dc_lanes;
      core4_in_weight = {16{dc_weight}};
      core4_in_div = pass == 2'd0 ? luma_div : (pass == 2'd1 ? cb_div : cr_div);
      core4_in_mod = pass == 2'd0 ? luma_mod : (pass == 2'd1 ? cb_mod : cr_mod);
    end else begin
      core4_in_kind = KIND_BLOCK;
      core4_in_tag  = issue4_tag;
      for (int k = 0; k < 16; k++) begin
        core4_in_coef[k] = dq_t'(issue4_coef[k]);
      end
      core4_in_weight = issue4_weight;
      core4_in_div = issue4_div;
      core4_in_mod = issue4_mod;
    end
  end

  ntv_itq_core4 #(
      .TAG_W(TAG_W)
  ) u_core4 (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sync.flush),
      .in_valid(core4_in_valid),
      .in_tag(core4_in_tag),
      .in_kind(core4_in_kind),
      .in_coef(core4_in_coef),
      .in_weight(core4_in_weight),
      .in_div(core4_in_div),
      .in_mod(core4_in_mod),
      .in_has_dc(!dc_issue && issue4_has_dc),
      .dc_tag(dc_tag),
      .dc_value(dc_value),
      .scaled_valid(scaled_valid),
      .scaled_tag(scaled_tag),
      .scaled_kind(scaled_kind),
      .scaled(scaled),
      .out_valid(core4_valid),
      .out_tag(core4_tag),
      .out_res(core4_res)
  );

  // Issue 8x8 rows
  assign issue8_valid = fetch_valid && transform_8x8 && fetch_index < 5'd16;
  assign issue8 = fetch_index[3:0];
  assign issue8_block = issue8[3:2];
  assign issue8_pair = issue8[1:0];

  // Rows 2p and 2p+1 of an 8x8 block are one 4x4 coefficient entry
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 8; k++) begin
        issue8_coef[h][k]   = fetch_coef[{1'(h), 3'(k)}];
        issue8_weight[h][k] = weight_8x8(scaling, !intra, {issue8_pair, 1'(h), 3'(k)});
      end
    end
  end

  ntv_itq_core8 u_core8 (
      .clk(clk),
      .rst_n(rst_n),
      .flush(sync.flush),
      .in_valid(issue8_valid),
      .in_block(issue8_block),
      .in_pair(issue8_pair),
      .in_coef(issue8_coef),
      .in_weight(issue8_weight),
      .in_div(luma_div),
      .in_mod(luma_mod),
      .out_valid(core8_valid),
      .out_block(core8_block),
      .out_pair(core8_pair),
      .out_res(core8_res)
  );

  // Count issued and retired blocks
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state != S_XFORM) begin
      luma4_retired  <= '0;
      chroma_retired <= '0;
      col8_retired   <= '0;
    end else begin
      if (core4_valid && !core4_tag[5]) begin
        luma4_retired <= luma4_retired + 1'b1;
      end
      if (core4_valid && core4_tag[5]) begin
        chroma_retired <= chroma_retired + 1'b1;
      end
      if (core8_valid) begin
        col8_retired <= col8_retired + 6'd2;
      end
    end
  end

  // Place transform results
  always_ff @(posedge clk) begin
    if (core4_valid) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          if (!core4_tag[5]) begin
            res_luma[{core4_tag[3:2], 2'(r)}][{core4_tag[1:0], 2'(c)}] <= core4_res[r*4+c];
          end else begin
            res_chroma[{
              core4_tag[1], 2'(r)
            }][{
              core4_tag[4], core4_tag[0], 2'(c)
            }] <= core4_res[r*4+c];
          end
        end
      end
    end
    if (core8_valid) begin
      for (int h = 0; h < 2; h++) begin
        for (int r = 0; r < 8; r++) begin
          res_luma[{core8_block[1], 3'(r)}][{core8_block[0], core8_pair, 1'(h)}] <= core8_res[h][r];
        end
      end
    end
  end

  // Release rows as their stripes complete
  always_comb begin
    if (transform_8x8) begin
      luma_rows_ready = col8_retired >= 6'd32 ? 5'd16 : (col8_retired >= 6'd16 ? 5'd8 : 5'd0);
    end else begin
      luma_rows_ready = {luma4_retired[4:2], 2'b00};
    end
    chroma_rows_ready = {1'b0, chroma_retired[3:2], 2'b00};
    if (write_row < 5'd16) begin
      row_ready = write_row < luma_rows_ready;
    end else begin
      row_ready = write_row - 5'd16 < chroma_rows_ready;
    end
  end

  // Write residual rows
  always_ff @(posedge clk) begin
    if (!rst_n || sync.flush || state != S_XFORM) begin
      write_row   <= '0;
      resid.wr_en <= 1'b0;
    end else begin
      resid.wr_en <= 1'b0;
      if (row_ready && write_row < 5'(RESID_ROWS)) begin
        resid.wr_en <= 1'b1;
        write_row   <= write_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    resid.wr_addr <= write_row;
    resid.wr_bank <= bank;
    if (write_row < 5'd16) begin
      resid.wr_data <= res_luma[write_row[3:0]];
    end else begin
      resid.wr_data <= res_chroma[write_row[2:0]];
    end
  end

  // Fields the residual path does not use
  logic unused;
  assign unused = ^{ctrl.conceal, ctrl.last_in_pic, slice_word, pairs, scaled_tag[5], scaled_tag[3:0]};

endmodule
