// Top-level testbench
module ntv_top_tb;
  import ntv_pkg::*;

  // Buffers of the one context under test
  localparam longint unsigned CMD_BASE = 64'h00_0010_0000;
  localparam longint unsigned CPL_BASE = 64'h00_0020_0000;
  localparam longint unsigned STREAM_BASE = 64'h00_1000_0000;
  localparam longint unsigned DPB_BASE = 64'h00_8000_0000;
  localparam longint unsigned IBUF_BASE = 64'h00_9000_0000;
  localparam int unsigned IBUF_BYTES = 4 << 20;

  // A smaller intermediate buffer (+ibuf_bytes) makes the syntax ring wrap on short streams
  int unsigned ibuf_bytes = IBUF_BYTES;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned CTX = 2;
  localparam int unsigned CMD_ENTRIES = 16;
  localparam int unsigned CPL_ENTRIES = 64;
  longint unsigned slot_dpb_base = DPB_BASE;
  bit dump_mode = 0;
  bit plan_mode = 0;

  logic clk;
  logic rst_n;
  logic irq;

  // AXI4-Lite
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // AXI4
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  ntv_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq)
  );

  ntv_axil_master_bfm #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W)
  ) u_axil (
      .clk(clk),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .awprot(s_axil_awprot),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .arprot(s_axil_arprot),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  ntv_axi_mem_bfm #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) u_axi_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  `include "ntv_cmd_tasks.svh"

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test settings from plusargs
  string test_name;
  string stream_path;
  string ffmpeg_path;
  string model_path;
  string before_path;
  string motion_path;
  string ring_path;
  int unsigned width = 176;
  int unsigned height = 144;
  int unsigned width_mbs;
  int unsigned height_mbs;
  int unsigned slot_bytes;
  int unsigned coded_lines;
  int unsigned timeout_cycles = 1_500_000;
  int unsigned stall_cycles = 200_000;

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;
  longint unsigned last_activity = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (m_axi_awvalid || m_axi_arvalid) last_activity <= cycle;
  end

  function automatic void fail(string message);
    $display("tb_top: ERROR %s", message);
    errors++;
  endfunction

  // Expected frames, read once from raw 4:2:0 files
  typedef byte unsigned frame_t[];
  frame_t ffmpeg_frames[$];
  frame_t model_frames [$];
  frame_t before_frames[$];

  function automatic int load_frames(string path, int unsigned frame_bytes, ref frame_t frames[$]);
    int fd;
    int value;
    frame_t frame;
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    forever begin
      frame = new[frame_bytes];
      for (int unsigned i = 0; i < frame_bytes; i++) begin
        value = $fgetc(fd);
        if (value < 0) begin
          $fclose(fd);
          return frames.size();
        end
        frame[i] = byte'(value);
      end
      frames.push_back(frame);
    end
  endfunction

  // Byte offsets within a slot. Without frame_mbs_only_flag a block holds four lines of one
  // field, so the block row and line come from the field line.
  bit frame_mbs_only = 1;
  bit monochrome = 0;

  // A stream with a bad slice (+concealed) ends CONCEALED and is compared with the model only,
  // because ffmpeg decodes what the specification ends at the failing macroblock
  bit concealed_mode = $test$plusargs("concealed");

  function automatic longint unsigned luma_offset(int unsigned x, int unsigned y);
    int unsigned page_columns;
    int unsigned page_y;
    int unsigned block_row;
    int unsigned line;
    page_columns = (width_mbs + 1) / 2;
    page_y = y & 31;
    block_row = frame_mbs_only ? page_y >> 2 : (page_y & 1) * 4 + ((page_y >> 1) >> 2);
    line = frame_mbs_only ? page_y & 3 : (page_y >> 1) & 3;
    return longint'(((y >> 5) * page_columns + (x >> 5)) * PAGE_BYTES + PAGE_LUMA_OFFSET +
                    (block_row * 2 + ((x & 31) >> 4)) * 64 + line * 16 + (x & 15));
  endfunction

  // Offset of the Cb sample of a chroma pair; Cr follows it
  function automatic longint unsigned chroma_offset(int unsigned x, int unsigned y);
    int unsigned page_columns;
    int unsigned page_y;
    int unsigned block_row;
    int unsigned line;
    page_columns = (width_mbs + 1) / 2;
    page_y = y & 15;
    block_row = frame_mbs_only ? page_y >> 2 : (page_y & 1) * 2 + ((page_y >> 1) >> 2);
    line = frame_mbs_only ? page_y & 3 : (page_y >> 1) & 3;
    return longint'(((y >> 4) * page_columns + (x >> 4)) * PAGE_BYTES + PAGE_CHROMA_OFFSET +
                    (block_row * 2 + ((x & 15) >> 3)) * 64 + line * 16 + (x & 7) * 2);
  endfunction

  // Untile one picture of a slot into a raw frame of the coded size
  function automatic frame_t read_slot(int unsigned slot);
    frame_t frame;
    longint unsigned base;
    int unsigned coded_width;
    int unsigned coded_height;
    int unsigned luma_bytes;
    coded_width = width_mbs * 16;
    coded_height = height_mbs * 16;
    luma_bytes = coded_width * coded_height;
    base = slot_dpb_base + longint'(slot) * slot_bytes;
    frame = new[luma_bytes * 3 / 2];
    for (int unsigned y = 0; y < coded_height; y++) begin
      for (int unsigned x = 0; x < coded_width; x++) begin
        frame[y*coded_width+x] = u_axi_mem.mem_read8(base + luma_offset(x, y));
      end
    end
    for (int unsigned y = 0; y < coded_height / 2; y++) begin
      for (int unsigned x = 0; x < coded_width / 2; x++) begin
        frame[luma_bytes+y*coded_width/2+x] = u_axi_mem.mem_read8(base + chroma_offset(x, y));
        frame[luma_bytes*5/4+y*coded_width/2+x] =
            u_axi_mem.mem_read8(base + chroma_offset(x, y) + 1);
      end
    end
    return frame;
  endfunction

  // Error map and picture descriptor of a slot, which follow the pages
  function automatic void check_slot_tail(string label, int unsigned slot, int poc,
                                          int pic_structure);
    longint unsigned base;
    longint unsigned map;
    longint unsigned descriptor;
    int unsigned pages;
    int unsigned errored;
    int descriptor_poc;
    int descriptor_errmb;
    int descriptor_width;
    int descriptor_height;
    int descriptor_structure;
    int descriptor_chroma;
    pages = ((width_mbs + 1) / 2) * ((height_mbs + 1) / 2);
    base = slot_dpb_base + longint'(slot) * slot_bytes;
    map = base + longint'(pages) * PAGE_BYTES;
    errored = 0;
    for (int unsigned mb = 0; mb < width_mbs * height_mbs; mb++) begin
      if (u_axi_mem.mem_read8(map + longint'(mb)) != EMAP_DECODED) errored++;
    end
    if (errored != 0 && !concealed_mode)
      fail($sformatf("%s: error map marks %0d macroblocks", label, errored));
    descriptor = (map + longint'(width_mbs * height_mbs) + 63) & ~longint'(63);
    descriptor_poc = int'(u_axi_mem.mem_read32(descriptor + 24));
    descriptor_errmb = int'(u_axi_mem.mem_read32(descriptor + 28));
    descriptor_width = int'(u_axi_mem.mem_read8(descriptor + 12)) +
        256 * int'(u_axi_mem.mem_read8(descriptor + 13));
    descriptor_height = int'(u_axi_mem.mem_read8(descriptor + 14)) +
        256 * int'(u_axi_mem.mem_read8(descriptor + 15));
    descriptor_structure = int'(u_axi_mem.mem_read8(descriptor + 10));
    descriptor_chroma = int'(u_axi_mem.mem_read8(descriptor + 11));
    if (descriptor_poc != poc || (descriptor_errmb != 0 && !concealed_mode) ||
        descriptor_structure != pic_structure ||
        !(pic_structure == PS_FRAME || pic_structure == PS_MBAFF ||
          (!frame_mbs_only && (pic_structure == PS_PAIR || concealed_mode))) ||
        descriptor_chroma != (monochrome ? 0 : 1) || descriptor_width != width_mbs * 16 ||
        descriptor_height != height_mbs * 16)
      fail($sformatf(
           "%s: descriptor %0dx%0d chroma %0d structure %0d poc %0d errmb %0d, PIC entry structure %0d poc %0d",
           label,
           descriptor_width,
           descriptor_height,
           descriptor_chroma,
           descriptor_structure,
           descriptor_poc,
           descriptor_errmb,
           pic_structure,
           poc
           ));
  endfunction

  // Compare a coded-size frame with an expected frame of size w x h; returns the mismatch count
  function automatic int compare_frame(string label, frame_t actual, frame_t expected,
                                       int unsigned expected_width, int unsigned expected_height,
                                       input bit report = 1);
    int unsigned coded_width;
    int unsigned coded_height;
    int unsigned count;
    int unsigned plane_width;
    int unsigned plane_height;
    int unsigned actual_base;
    int unsigned expected_base;
    string first;
    coded_width = width_mbs * 16;
    coded_height = height_mbs * 16;
    count = 0;
    first = "";
    for (int plane = 0; plane < (monochrome ? 1 : 3); plane++) begin
      plane_width   = plane == 0 ? expected_width : expected_width / 2;
      plane_height  = plane == 0 ? expected_height : expected_height / 2;
      actual_base   = plane == 0 ? 0 : coded_width * coded_height * (plane == 1 ? 4 : 5) / 4;
      expected_base = plane == 0 ? 0 : expected_width * expected_height * (plane == 1 ? 4 : 5) / 4;
      for (int unsigned y = 0; y < plane_height; y++) begin
        for (int unsigned x = 0; x < plane_width; x++) begin
          byte unsigned got;
          byte unsigned want;
          got  = actual[actual_base+y*(plane==0?coded_width : coded_width/2)+x];
          want = expected[expected_base+y*plane_width+x];
          if (got != want) begin
            if (count == 0)
              first = $sformatf(
                  "plane %0d x=%0d y=%0d got %0d expected %0d", plane, x, y, got, want
              );
            count++;
          end
        end
      end
    end
    if (count != 0 && report)
      fail($sformatf("%s: %0d samples differ, first %s", label, count, first));
    return count;
  endfunction

  // PIC entries of the model, whose structure and POC each PIC entry must carry
  typedef struct {
    string structure;
    int poc;
    int errmb;
  } model_pic_t;
  model_pic_t model_pics[$];
  string completions_path;

  function automatic void load_completions(string path);
    int fd;
    string line;
    string kind;
    int ctx;
    int tag;
    int slot;
    int poc;
    int errmb;
    string structure;
    model_pic_t pic;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read model completions from '%s'", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "PIC ctx=%d tag=%d slot=%d poc=%d struct=%s errmb=%d", ctx, tag, slot, poc,
                  structure, errmb) != 6)
        continue;
      if (ctx != CTX) continue;
      pic.poc = poc;
      pic.structure = structure;
      pic.errmb = errmb;
      model_pics.push_back(pic);
    end
    $fclose(fd);
  endfunction

  // Check each picture at the moment its PIC entry becomes visible
  int unsigned pics_checked = 0;

  task automatic check_pictures();
    forever begin
      wait (drv_pics.size() > pics_checked);
      while (drv_pics.size() > pics_checked) begin
        drv_pic_t pic;
        frame_t   frame;
        pic = drv_pics[pics_checked];
        if (dump_mode || plan_mode) begin
          pics_checked++;
          continue;
        end
        frame = read_slot(pic.slot);
        checks++;
        $display("tb_top: picture %0d in slot %0d poc %0d", pics_checked, pic.slot, pic.poc);
        if (pic.errmb != 0 && !concealed_mode)
          fail($sformatf("picture %0d reports %0d errored macroblocks", pics_checked, pic.errmb));
        if (completions_path != "") begin
          if (pics_checked >= model_pics.size())
            fail($sformatf("picture %0d has no model PIC entry", pics_checked));
          else if (drv_struct_name(pic.structure) != model_pics[pics_checked].structure ||
                   pic.poc != model_pics[pics_checked].poc ||
                   pic.errmb != model_pics[pics_checked].errmb)
            fail($sformatf(
                 "picture %0d: PIC entry struct=%s poc=%0d errmb=%0d, model struct=%s poc=%0d errmb=%0d (ntv_dpb)",
                 pics_checked,
                 drv_struct_name(pic.structure),
                 pic.poc,
                 pic.errmb,
                 model_pics[pics_checked].structure,
                 model_pics[pics_checked].poc,
                 model_pics[pics_checked].errmb
                 ));
        end
        if (pics_checked < ffmpeg_frames.size()) begin
          void'(compare_frame(
              $sformatf(
                  "picture %0d vs ffmpeg", pics_checked
              ),
              frame,
              ffmpeg_frames[pics_checked],
              width,
              height
          ));
        end else begin
          fail($sformatf("picture %0d has no ffmpeg frame", pics_checked));
        end
        if (pics_checked < model_frames.size()) begin
          void'(compare_frame(
              $sformatf(
                  "picture %0d vs model", pics_checked
              ),
              frame,
              model_frames[pics_checked],
              width,
              height
          ));
        end
        pics_checked++;
      end
    end
  endtask

  // Every write must fall in_buffer the rings and buffers the test registered
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid && m_axi_awready && test_name != "buserr" && !plan_mode) begin
      longint unsigned address;
      bit in_buffer;
      address = longint'(m_axi_awaddr);
      in_buffer = (address >= CPL_BASE && address + 64 <= CPL_BASE + CPL_ENTRIES * 32) ||
               (address >= IBUF_BASE && address + 64 <= IBUF_BASE + ibuf_bytes) ||
               (address >= DPB_BASE && address + 64 <= DPB_BASE + longint'(SLOTS) * slot_bytes);
      if (!in_buffer) fail($sformatf("write to 0x%0h is outside every registered buffer", address));
    end
  end

  // Pair write bursts with their data: ring words are kept in write order, and every burst
  // waits per ID for its response
  typedef struct {
    longint unsigned address;
    int unsigned id;
    bit [1:0] halves;
  } burst_t;
  burst_t aw_bursts[$];
  burst_t written[16][$];
  int unsigned w_beat = 0;
  logic [255:0] ring_words[$];
  int unsigned pics_visible = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_bursts.delete();
      w_beat <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.address = longint'(m_axi_awaddr);
        burst.id = int'(m_axi_awid);
        burst.halves = '0;
        aw_bursts.push_back(burst);
      end
      if (m_axi_wvalid && m_axi_wready && aw_bursts.size() > 0) begin
        longint unsigned address;
        address = aw_bursts[0].address + longint'(w_beat) * 32;
        if (m_axi_wstrb != '0) aw_bursts[0].halves[w_beat%2] = 1'b1;
        if (address >= IBUF_BASE + IBUF_RING_OFFSET && address < IBUF_BASE + ibuf_bytes &&
            m_axi_wstrb != '0)
          ring_words.push_back(m_axi_wdata);
        if (m_axi_wlast) begin
          written[aw_bursts[0].id].push_back(aw_bursts[0]);
          void'(aw_bursts.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // A PIC entry can become visible once its own write has its response, so every write
      // of its picture must be in memory by then
      if (m_axi_bvalid && m_axi_bready && written[m_axi_bid].size() > 0) begin
        burst_t burst;
        burst = written[m_axi_bid].pop_front();
        for (int half = 0; half < 2; half++) begin
          longint unsigned entry;
          entry = burst.address + longint'(half) * 32;
          if (burst.halves[half] && entry >= CPL_BASE && entry < CPL_BASE + CPL_ENTRIES * 32 &&
              u_axi_mem.mem_read8(
                  entry
              ) == CPL_PIC) begin
            int unsigned slot;
            slot = int'(u_axi_mem.mem_read8(entry + 3));
            if (plan_mode) begin
              plan_check_pic(entry);
              continue;
            end
            checks++;
            if (dump_mode) begin
              dump_picture(slot, entry);
              continue;
            end
            check_slot_tail($sformatf(
                            "slot %0d at the response of PIC entry %0d", slot, pics_visible), slot,
                            int'(u_axi_mem.mem_read32(entry + 8)),
                            int'(u_axi_mem.mem_read8(entry + 2)));
            if (pics_visible < ffmpeg_frames.size()) begin
              void'(compare_frame(
                  $sformatf(
                      "slot %0d at the response of PIC entry %0d", slot, pics_visible
                  ),
                  read_slot(
                      slot
                  ),
                  ffmpeg_frames[pics_visible],
                  width,
                  height
              ));
            end
            pics_visible++;
          end
        end
      end
    end
  end

  // Compare the ring words with the model's record stream
  task automatic check_ring();
    bit job_reported;
    int fd;
    int value;
    int unsigned word;
    logic [255:0] expected;
    if (ring_path == "") return;
    fd = $fopen(ring_path, "rb");
    if (fd == 0) begin
      fail($sformatf("cannot read the model ring %s", ring_path));
      return;
    end
    word = 0;
    job_reported = 0;
    forever begin
      expected = '0;
      for (int i = 0; i < 32; i++) begin
        value = $fgetc(fd);
        if (value < 0) break;
        expected[8*i+:8] = value[7:0];
      end
      if (value < 0) break;
      checks++;
      if (word >= ring_words.size()) begin
        fail($sformatf(
             "ring: front end wrote %0d words, the model has more (ntv_mbsyn, ntv_dpb)",
             ring_words.size()
             ));
        break;
      end
      // Job numbers are compared once and then masked, so that the rest of the ring is still
      // compared when the host numbers its jobs from another start than the model
      if (expected[7:0] == REC_PIC && ring_words[word][7:0] == REC_PIC &&
          ring_words[word][59:56] !== expected[59:56]) begin
        if (!job_reported)
          fail($sformatf(
               "ring: picture record %0d carries job %0d, the model job %0d (ntv_host)",
               word,
               ring_words[word][59:56],
               expected[59:56]
               ));
        job_reported = 1;
        expected[59:56] = ring_words[word][59:56];
      end
      if (ring_words[word] !== expected) begin
        int first_byte;
        first_byte = 0;
        while (first_byte < 31 && ring_words[word][8*first_byte+:8] === expected[8*first_byte+:8])
        first_byte++;
        fail($sformatf(
             "ring: word %0d (kind %0d) differs from byte %0d: front end %h, model %h (ntv_mbsyn, ntv_dpb)",
             word,
             expected[7:0],
             first_byte,
             ring_words[word],
             expected
             ));
        break;
      end
      word++;
    end
    $fclose(fd);
    $display("tb_top: ring: %0d words compared", word);
  endtask

  // Pixels before deblocking: rows the reconstruction stage writes into the deblocking buffer.
  // The model writes one frame per picture serial, which counts from 1, with both fields of a
  // pair in their lines.
  logic [127:0] recon_rows[24];
  bit recon_pending = 0;
  int unsigned recon_mb = 0;
  int unsigned recon_mb_x = 0;
  int unsigned recon_mb_y = 0;
  bit recon_field_mb = 0;
  parity_e recon_structure = FIELD_FRAME;
  bit recon_mbaff = 0;
  int picture_index = -1;
  int recon_picture = -1;
  int unsigned recon_mismatches = 0;
  int unsigned recon_compared = 0;

  // Frame line of row r of a macroblock with rows_per_mb rows. A field picture macroblock takes
  // line 2r + parity of its field row, and an MBAFF field macroblock line 2r + parity of its pair.
  function automatic int unsigned recon_line(int unsigned row, int unsigned rows_per_mb);
    if (recon_structure != FIELD_FRAME)
      return 2 * (recon_mb_y * rows_per_mb + row) + (recon_structure == FIELD_BOTTOM ? 1 : 0);
    if (recon_mbaff && recon_field_mb)
      return (recon_mb_y >> 1) * 2 * rows_per_mb + 2 * row + (recon_mb_y & 1);
    return recon_mb_y * rows_per_mb + row;
  endfunction

  function automatic void check_recon_mb(int picture, int unsigned mb_addr);
    int unsigned coded_width;
    int unsigned luma_bytes;
    frame_t expected;
    if (picture < 0 || picture >= before_frames.size()) return;
    expected = before_frames[picture];
    recon_compared++;
    checks++;
    coded_width = width_mbs * 16;
    luma_bytes = coded_width * height_mbs * 16;
    for (int row = 0; row < 24; row++) begin
      for (int i = 0; i < 16; i++) begin
        byte unsigned got;
        byte unsigned want;
        got = recon_rows[row][8*i+:8];
        if (row < 16) begin
          want = expected[recon_line(row, 16)*coded_width+recon_mb_x*16+i];
        end else begin
          int unsigned base;
          if (monochrome) break;
          base = luma_bytes + (i >= 8 ? luma_bytes / 4 : 0);
          want = expected[base+recon_line(row-16, 8)*(coded_width/2)+recon_mb_x*8+(i%8)];
        end
        if (got != want) begin
          if (recon_mismatches < 5)
            fail($sformatf(
                 "ntv_intra: picture %0d macroblock %0d row %0d sample %0d is %0d, model %0d",
                 picture,
                 mb_addr,
                 row,
                 i,
                 got,
                 want
                 ));
          recon_mismatches++;
          return;
        end
      end
    end
  endfunction

  // Step controls name the macroblock a step holds after the pulse, so they are sampled in the
  // cycle after it. The rows of the previous macroblock are complete by then, because a write
  // sampled at the pulse still belongs to it.
  bit pulse_seen = 0;
  bit pic_start_seen = 0;
  bit flush_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_seen <= 0;
      pic_start_seen <= 0;
      flush_seen <= 0;
      recon_pending <= 0;
    end else begin
      pic_start_seen <= u_dut.sync.pic_start;
      if (u_dut.sync.pic_start && !pic_start_seen) begin
        picture_index <= picture_index + 1;
        $display("tb_top: back end starts picture %0d (serial %0d) at cycle %0d",
                 picture_index + 1, u_dut.sync.pic.serial, cycle);
      end
      flush_seen <= u_dut.sync.flush;
      if (u_dut.sync.flush && !flush_seen) begin
        $display("tb_top: back end flushes picture serial %0d at cycle %0d", u_dut.sync.pic.serial,
                 cycle);
      end
      pulse_seen <= u_dut.sync.dbf_pulse;
      if (pulse_seen) begin
        if (recon_pending && before_frames.size() > 0) check_recon_mb(recon_picture, recon_mb);
        recon_pending <= u_dut.sync.step_valid[5];
        recon_mb <= int'(u_dut.sync.step_ctrl[5].rec.mb_addr);
        recon_mb_x <= int'(u_dut.sync.step_ctrl[5].rec.mb_x);
        recon_mb_y <= int'(u_dut.sync.step_ctrl[5].rec.mb_y);
        recon_field_mb <= u_dut.sync.step_ctrl[5].rec.field;
        recon_structure <= u_dut.sync.pic.structure;
        recon_mbaff <= u_dut.sync.pic.mbaff;
        recon_picture <= int'(u_dut.sync.pic.serial) - 1;
      end
      if (u_dut.recon.wr_en && u_dut.recon.wr_addr < 24)
        recon_rows[u_dut.recon.wr_addr] <= u_dut.recon.wr_data;
    end
  end

  // Measure the cycles each back end stage holds a macroblock, from the pulse to its ready
  localparam int STAGES = 5;
  localparam string STAGE_NAMES[STAGES] = '{"mvp", "itq", "inter", "intra", "dbf"};
  localparam int STAGE_STEPS[STAGES] = '{1, 3, 4, 5, 6};
  longint stage_cycles[STAGES];
  longint stage_mbs[STAGES];
  int stage_count[STAGES];
  bit stage_busy[STAGES];
  longint pulse_cycles = 0;
  longint pulse_mbs = 0;
  longint last_pulse = -1;

  function automatic bit stage_ready(int stage);
    case (stage)
      0: return u_dut.sync.mvp_ready;
      1: return u_dut.sync.itq_ready;
      2: return u_dut.sync.inter_ready;
      3: return u_dut.sync.intra_ready;
      default: return u_dut.sync.dbf_ready;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) stage_busy[stage] <= 0;
      last_pulse <= -1;
    end else begin
      // Count the cycles of a held macroblock until the stage is ready again
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_busy[stage]) begin
          if (stage_ready(stage)) begin
            stage_cycles[stage] += stage_count[stage];
            stage_mbs[stage]++;
            stage_busy[stage] <= 0;
          end else begin
            stage_count[stage]++;
          end
        end
      end
      if (pulse_seen) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          if (u_dut.sync.step_valid[STAGE_STEPS[stage]]) begin
            stage_busy[stage] <= 1;
            stage_count[stage] = 1;
          end
        end
      end
      // Pulse spacing while the first step holds a macroblock
      if (u_dut.sync.dbf_pulse) begin
        if (last_pulse >= 0 && u_dut.sync.step_valid[0]) begin
          pulse_cycles += longint'(cycle) - last_pulse;
          pulse_mbs++;
        end
        last_pulse <= longint'(cycle);
      end
    end
  end

  function automatic void report_stage_cycles();
    string line;
    line = $sformatf(
        "tb_top: back end cycles per macroblock: pulse spacing %0.1f",
        pulse_mbs ? real'(pulse_cycles) / pulse_mbs : 0.0
    );
    for (int stage = 0; stage < STAGES; stage++)
    line = {
      line,
      $sformatf(
          ", %s %0.1f",
          STAGE_NAMES[stage],
          stage_mbs[stage] ? real'(stage_cycles[stage]) / stage_mbs[stage] : 0.0
      )
    };
    $display("%s", line);
  endfunction

  // Motion from ntv_mvp against the model's motion, keyed by picture serial and address
  typedef int motion_line_t[];
  motion_line_t model_motion[longint];
  int unsigned motion_compared = 0;
  int unsigned motion_mismatches = 0;

  function automatic void load_motion(string path);
    int fd;
    int serial;
    int mb_addr;
    motion_line_t line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read model motion from '%s'", path));
      return;
    end
    while ($fscanf(
        fd, "%d %d", serial, mb_addr
    ) == 2) begin
      line = new[97];
      for (int i = 0; i < 97; i++) void'($fscanf(fd, "%d", line[i]));
      model_motion[longint'(serial)*65536+mb_addr] = line;
    end
    $fclose(fd);
  endfunction

  function automatic void motion_error(string message);
    if (motion_mismatches < 10) fail(message);
    else errors++;
    motion_mismatches++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && model_motion.num() > 0 && u_dut.motion_dbf.valid && u_dut.motion_dbf.ready) begin
      mb_motion_t got;
      longint key;
      motion_line_t line;
      got = u_dut.motion_dbf.motion;
      key = longint'(u_dut.sync.pic.serial) * 65536 + longint'(got.mb_addr) +
          (u_dut.sync.pic.structure == FIELD_BOTTOM ? 32768 : 0);
      motion_compared++;
      if (!model_motion.exists(key)) begin
        motion_error($sformatf(
                     "ntv_mvp: picture serial %0d macroblock %0d has no model motion",
                     u_dut.sync.pic.serial,
                     got.mb_addr
                     ));
      end else begin
        line = model_motion[key];
        if (int'(got.intra) != line[0])
          motion_error($sformatf(
                       "ntv_mvp: serial %0d macroblock %0d intra flag differs",
                       u_dut.sync.pic.serial,
                       got.mb_addr
                       ));
        for (int block = 0; block < 16 && line[0] == 0; block++) begin
          for (int list = 0; list < 2; list++) begin
            blk_motion_t block_motion;
            mv_t vector;
            int want_ref;
            int want_x;
            int want_y;
            block_motion = got.blocks[block];
            vector = block_motion.mv[list];
            want_ref = line[1+block*6+list];
            want_x = line[3+block*6+list*2];
            want_y = line[4+block*6+list*2];
            if (block_motion.pred_flags[list] != (want_ref >= 0)) begin
              motion_error($sformatf(
                           "ntv_mvp: serial %0d macroblock %0d block %0d list %0d use differs",
                           u_dut.sync.pic.serial,
                           got.mb_addr,
                           block,
                           list
                           ));
            end else if (want_ref >= 0 && (int'(block_motion.ref_idx[list]) != want_ref ||
                                           int'(vector.x) != want_x || int'(vector.y) != want_y)) begin
              motion_error($sformatf(
                           "ntv_mvp: serial %0d macroblock %0d block %0d list %0d is %0d (%0d, %0d), model %0d (%0d, %0d)",
                           u_dut.sync.pic.serial,
                           got.mb_addr,
                           block,
                           list,
                           block_motion.ref_idx[list],
                           vector.x,
                           vector.y,
                           want_ref,
                           want_x,
                           want_y
                           ));
            end
          end
        end
      end
    end
  end

  // Performance counters (+perf)
  // With +perf the memory model answers every read after exactly +read_latency cycles and
  // keeps its random ready and valid, and the counters below are printed per picture.
  bit perf_mode = 0;
  int unsigned perf_latency = 120;
  longint perf_decode_cycle = -1;
  longint perf_done_cycle = -1;
  int unsigned perf_dones_seen = 0;

  initial begin
    if ($test$plusargs("perf")) begin
      perf_mode = 1;
      void'($value$plusargs("read_latency=%d", perf_latency));
      u_axi_mem.lat_min = perf_latency;
      u_axi_mem.lat_max = perf_latency;
      $display("perf: read latency %0d cycles", perf_latency);
    end
  end

  // Back end pictures: span from pic_start to the next, stage-bound cycles, prediction reads
  localparam int PERF_PICTURES = 64;
  longint perf_be_start[PERF_PICTURES];
  longint perf_be_end[PERF_PICTURES];
  longint perf_be_busy[PERF_PICTURES];
  longint perf_be_pulses[PERF_PICTURES];
  longint perf_refc_bytes[PERF_PICTURES];
  int perf_be_serial[PERF_PICTURES];
  int perf_be_count = 0;
  bit perf_pic_start_seen = 0;

  // Front end pictures: span between picture queue pushes
  longint perf_fe_start[PERF_PICTURES];
  int perf_fe_count = 0;
  longint perf_fe_end = -1;

  // CABAC: cycles with a residual block or a coded_block_flag decision outstanding, per slice
  localparam int PERF_SLICES = 256;
  longint perf_slice_cycles[PERF_SLICES];
  longint perf_slice_mbs[PERF_SLICES];
  bit perf_slice_intra[PERF_SLICES];
  int perf_slice_count = 0;
  bit perf_residual_open = 0;
  bit perf_flag_open = 0;

  // Print each figure once its picture or slice is complete, so an aborted run keeps them
  function automatic void perf_print_back_end(int index);
    $display(
        "perf: back end picture %0d serial %0d cycles %0d stage_busy %0d pulses %0d refc_bytes %0d",
        index,
        perf_be_serial[index],
        perf_be_end[index] - perf_be_start[index],
        perf_be_busy[index],
        perf_be_pulses[index],
        perf_refc_bytes[index]
    );
    $fflush();
  endfunction

  function automatic void perf_print_slice(int index);
    $display("perf: cabac slice %0d intra %0d macroblocks %0d residual_cycles %0d", index,
             perf_slice_intra[index], perf_slice_mbs[index], perf_slice_cycles[index]);
    $fflush();
  endfunction

  function automatic bit perf_is_flag_context(cabac_ctx_t index);
    return index >= 85 && index <= 104;
  endfunction

  always @(posedge clk) begin
    if (perf_mode && rst_n) begin
      int index;
      bit residual_request;
      bit stages_busy;

      // Record the back end picture boundaries
      perf_pic_start_seen <= u_dut.sync.pic_start;
      if (u_dut.sync.pic_start && !perf_pic_start_seen && perf_be_count < PERF_PICTURES) begin
        if (perf_be_count > 0) begin
          perf_be_end[perf_be_count-1] = longint'(cycle);
          perf_print_back_end(perf_be_count - 1);
        end
        perf_be_start[perf_be_count] = longint'(cycle);
        perf_be_end[perf_be_count] = longint'(cycle);
        perf_be_busy[perf_be_count] = 0;
        perf_be_pulses[perf_be_count] = 0;
        perf_refc_bytes[perf_be_count] = 0;
        perf_be_serial[perf_be_count] = int'(u_dut.sync.pic.serial);
        perf_be_count++;
      end
      index = perf_be_count - 1;
      if (index >= 0) begin
        stages_busy = 0;
        for (int stage = 0; stage < STAGES; stage++) stages_busy |= stage_busy[stage];
        if (stages_busy) perf_be_busy[index]++;
        if (u_dut.sync.dbf_pulse) begin
          perf_be_pulses[index]++;
          if (u_dut.sync.step_valid != '0) perf_be_end[index] = longint'(cycle);
        end
        if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == RD_REFC)
          perf_refc_bytes[index] += longint'(m_axi_arlen + 1) * (AXI_DATA_W / 8);
      end

      // Record the front end picture boundaries: picture queue pushes and the last ring write
      if (u_dut.picq.valid && u_dut.picq.ready && perf_fe_count < PERF_PICTURES) begin
        if (perf_fe_count > 0)
          $display("perf: front end picture %0d cycles %0d", perf_fe_count - 1,
                   longint'(cycle) - perf_fe_start[perf_fe_count-1]);
        perf_fe_start[perf_fe_count] = longint'(cycle);
        perf_fe_count++;
      end
      if (m_axi_awvalid && m_axi_awready && longint'(m_axi_awaddr) >= IBUF_BASE + IBUF_RING_OFFSET &&
          longint'(m_axi_awaddr) < IBUF_BASE + ibuf_bytes)
        perf_fe_end = longint'(cycle);

      // Count the CABAC residual cycles of each slice
      if (u_dut.cabac.init_valid && u_dut.cabac.init_ready && !u_dut.cabac.init_engine_only &&
          perf_slice_count < PERF_SLICES) begin
        if (perf_slice_count > 0) perf_print_slice(perf_slice_count - 1);
        perf_slice_cycles[perf_slice_count] = 0;
        perf_slice_mbs[perf_slice_count] = 0;
        perf_slice_intra[perf_slice_count] = u_dut.cabac.init_slice_type == SLICE_I;
        perf_slice_count++;
      end
      if (perf_slice_count > 0) begin
        residual_request = u_dut.cabac.req_valid && (u_dut.cabac.req_op == CABAC_RESIDUAL ||
            (u_dut.cabac.req_op == CABAC_DECISION && perf_is_flag_context(u_dut.cabac.req_ctx0)));
        if (residual_request || perf_residual_open || perf_flag_open)
          perf_slice_cycles[perf_slice_count-1]++;
        if (u_dut.cabac.mb_start) perf_slice_mbs[perf_slice_count-1]++;
        if (u_dut.cabac.req_valid && u_dut.cabac.req_ready) begin
          perf_residual_open <= u_dut.cabac.req_op == CABAC_RESIDUAL;
          perf_flag_open <= residual_request && u_dut.cabac.req_op == CABAC_DECISION;
        end else begin
          if (perf_residual_open && u_dut.cabac.req_ready) perf_residual_open <= 0;
          if (perf_flag_open && u_dut.cabac.rsp_valid) perf_flag_open <= 0;
        end
        if (u_dut.cabac.err) begin
          perf_residual_open <= 0;
          perf_flag_open <= 0;
        end
      end

      // Whole decoder: from the DECODE command to its DONE entry, and each picture's last write
      if (perf_decode_cycle < 0 && drv_expect.size() > 0 && drv_expect[drv_expect.size()-1].tag == 77) begin
        perf_decode_cycle = longint'(cycle);
        $display("perf: decode command at cycle %0d", cycle);
      end
      if (u_dut.picdone.valid)
        $display("perf: picture done serial %0d aborted %0d at cycle %0d", u_dut.picdone.info.serial,
                 u_dut.picdone.info.aborted, cycle);
      while (drv_dones.size() > perf_dones_seen) begin
        if (drv_dones[perf_dones_seen].tag == 77) perf_done_cycle = longint'(cycle);
        perf_dones_seen++;
      end
    end
  end

  function automatic void perf_report();
    if (!perf_mode) return;
    $display("perf: read latency %0d cycles, %0d macroblocks per picture", perf_latency,
             width_mbs * height_mbs);
    if (perf_be_count > 0) perf_print_back_end(perf_be_count - 1);
    if (perf_fe_count > 0)
      $display("perf: front end picture %0d cycles %0d", perf_fe_count - 1,
               perf_fe_end - perf_fe_start[perf_fe_count-1]);
    if (perf_slice_count > 0) perf_print_slice(perf_slice_count - 1);
    $display("perf: decode cycles %0d", perf_done_cycle >= 0 && perf_decode_cycle >= 0 ?
             perf_done_cycle - perf_decode_cycle : -1);
  endfunction

  `include "ntv_top_plan.svh"

  // Watchdogs end a test that stops making progress
  task automatic watchdog();
    forever begin
      @(posedge clk);
      if (cycle > timeout_cycles) begin
        fail($sformatf("watchdog: test not finished after %0d cycles", timeout_cycles));
        finish_test();
      end
      if (cycle - last_activity > stall_cycles) begin
        fail($sformatf("watchdog: no bus activity for %0d cycles at cycle %0d", stall_cycles, cycle
             ));
        finish_test();
      end
    end
  endtask

  task automatic finish_test();
    if (test_name != "selfcheck") check_ring();
    $display("tb_top: %0d AXI reads, %0d AXI writes, %0d PIC and %0d DONE entries",
             u_axi_mem.reads_accepted, u_axi_mem.writes_accepted, drv_pics.size(),
             drv_dones.size());
    if (before_path != "")
      $display(
          "tb_top: %0d reconstructed macroblocks compared, %0d differ",
          recon_compared,
          recon_mismatches
      );
    if (motion_path != "")
      $display(
          "tb_top: %0d motion records compared, %0d differences", motion_compared, motion_mismatches
      );
    report_stage_cycles();
    perf_report();
    if (plan_mode) plan_perf_report();
    if (u_axi_mem.protocol_errors != 0)
      fail($sformatf("%0d AXI protocol errors", u_axi_mem.protocol_errors));
    if (drv_errors != 0) fail($sformatf("%0d completion ring errors", drv_errors));
    if (u_axil.errors != 0) fail($sformatf("%0d register access errors", u_axil.errors));
    if (u_dut.u_tb_bus_check.errors != 0)
      fail($sformatf("%0d bus invariant errors", u_dut.u_tb_bus_check.errors));
    if (u_dut.u_tb_bus_check.commands.size() != 0)
      fail($sformatf("%0d commands fetched but not retired", u_dut.u_tb_bus_check.commands.size()));
    if (dump_mode) damage_summary();
    if (test_name == "buserr") buserr_summary();
    if (checks == 0) fail("nothing was compared");
    $display("tb_top: %s: %0d cycles, %0d pictures, %0d checks, %0d errors", test_name, cycle,
             pics_checked, checks, errors);
    $display("RESULT: %s", errors == 0 ? "PASS" : "FAIL");
    $finish;

    // The caller must not go on with its sequence after the result
    forever @(posedge clk);
  endtask

  // Picture management cases: OPEN with +open_slots, and CLOSE with pictures waiting. The model
  // ring is written with 16 slots, so the ring is not compared; pictures are.
  task automatic run_slot_case(input int length);
    int open_slots;
    bit ok;
    ring_path = "";
    if (!$value$plusargs("open_slots=%d", open_slots)) open_slots = SLOTS;
    drv_init(CMD_BASE, CMD_ENTRIES, CPL_BASE, CPL_ENTRIES);
    fork
      drv_cpl_monitor();
    join_none
    cmd_open(CTX, DPB_BASE, open_slots, slot_bytes, IBUF_BASE, IBUF_BYTES, 1, ST_OK);
    if (test_name == "ref_slots") begin
      // Fewer slots than max_num_ref_frames + 2: the DECODE is unsupported and outputs nothing
      cmd_decode(CTX, STREAM_BASE, length, 77, ST_UNSUPPORTED);
      cmd_flush(CTX, 78, ST_OK);
      cmd_close(CTX, 79, ST_OK);
    end else if (test_name == "close_waiting") begin
      // CLOSE drops the pictures still waiting; the context can then be opened again
      cmd_decode(CTX, STREAM_BASE, length, 77, ST_OK);
      cmd_close(CTX, 79, ST_OK);
      cmd_open(CTX, DPB_BASE, open_slots, slot_bytes, IBUF_BASE, IBUF_BYTES, 80, ST_OK);
      cmd_close(CTX, 81, ST_OK);
    end else begin
      // Fewer slots than the DPB size of the stream: bumping outputs earlier and nothing waits
      cmd_decode(CTX, STREAM_BASE, length, 77, ST_OK);
      cmd_flush(CTX, 78, ST_OK);
      cmd_close(CTX, 79, ST_OK);
    end
    drv_wait_done(timeout_cycles, ok);
    repeat (2 * drv_poll_cycles) @(posedge clk);
    checks++;
    $display("tb_top: %s with %0d slots: %0d pictures output, %0d DONE entries", test_name,
             open_slots, drv_pics.size(), drv_dones.size());
    if (test_name == "ref_slots") begin
      if (drv_pics.size() != 0)
        fail($sformatf("%0d pictures output by an unsupported DECODE", drv_pics.size()));
    end else if (test_name == "close_waiting") begin
      if (pics_checked == 0 || pics_checked >= ffmpeg_frames.size())
        fail($sformatf(
             "%0d of %0d pictures output before CLOSE, expected some but not all",
             pics_checked,
             ffmpeg_frames.size()
             ));
    end else if (pics_checked != ffmpeg_frames.size()) begin
      fail($sformatf("%0d pictures output, ffmpeg has %0d", pics_checked, ffmpeg_frames.size()));
    end
  endtask

  // Enable and fatal sweeps. DECODE commands of length 0 run behind a 64-entry command ring with
  // reads of 40 cycles and no backpressure, so each step moves the stop by exactly one cycle
  // against the command fetch.
  localparam int unsigned SWEEP_CMD_ENTRIES = 64;
  localparam int unsigned SWEEP_STEPS = 131;
  localparam int unsigned SWEEP_DECODES = 4;
  localparam int unsigned SWEEP_FATAL_DECODES = 30;
  localparam int unsigned SWEEP_LATENCY = 40;
  localparam int unsigned SWEEP_QUIET_CYCLES = 400;
  localparam int unsigned SWEEP_WAIT_LIMIT = 50_000;

  // The fetch reads at most two entries ahead, so no more than two reads may follow a stop
  localparam int unsigned SWEEP_READS_AFTER_STOP = 2;

  bit sweep_mode = 0;

  // Port state of the current step
  int unsigned sweep_next_entry = 0;
  int unsigned sweep_tail_entry = 0;
  int unsigned sweep_cmd_reads = 0;
  int unsigned sweep_reads_after_stop = 0;
  int sweep_reads_outstanding = 0;
  int sweep_writes_outstanding = 0;
  bit sweep_clear_armed = 0;
  bit sweep_fatal_armed = 0;
  bit sweep_stopped = 0;
  bit sweep_quiet = 0;
  longint sweep_tail_cycle = -1;
  longint sweep_stop_cycle = -1;
  longint sweep_error_cycle = -1;
  time sweep_stop_time = 0;
  int unsigned sweep_failed_steps = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reads_outstanding = 0;
      sweep_writes_outstanding = 0;
      sweep_next_entry = 0;
    end else if (sweep_mode) begin
      // Count transactions and check that command reads take the entries before the tail in order
      if (m_axi_arvalid && m_axi_arready) begin
        sweep_reads_outstanding++;
        if (int'(m_axi_arid) == RD_HOST_CMD) begin
          if (longint'(m_axi_araddr) != CMD_BASE + longint'(sweep_next_entry) * 64 ||
              sweep_next_entry == sweep_tail_entry)
            fail($sformatf(
                 "command read of 0x%0h at cycle %0d, the next entry is %0d and CMD_TAIL is %0d",
                 m_axi_araddr,
                 cycle,
                 sweep_next_entry,
                 sweep_tail_entry
                 ));
          sweep_next_entry = (sweep_next_entry + 1) % SWEEP_CMD_ENTRIES;
          sweep_cmd_reads++;
          if (sweep_stopped) sweep_reads_after_stop++;
        end
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) sweep_reads_outstanding--;
      if (m_axi_awvalid && m_axi_awready) sweep_writes_outstanding++;
      if (m_axi_bvalid && m_axi_bready) begin
        sweep_writes_outstanding--;
        if (m_axi_bresp != 2'b00 && sweep_error_cycle < 0) sweep_error_cycle = longint'(cycle);
      end

      // Nothing may be fetched or written while idle
      if (sweep_quiet && (m_axi_arvalid || m_axi_awvalid)) begin
        fail($sformatf("AXI address offered at cycle %0d after STATUS.IDLE", cycle));
        sweep_quiet = 0;
      end

      // Note when the tail moves and when the fetch must stop
      if (s_axil_awvalid && s_axil_awready) begin
        if (s_axil_awaddr == REG_CMD_TAIL) sweep_tail_cycle = longint'(cycle);
        if (s_axil_awaddr == REG_CTRL && !s_axil_wdata[0] && sweep_clear_armed) begin
          sweep_clear_armed = 0;
          sweep_stopped = 1;
          sweep_stop_cycle = longint'(cycle);
          sweep_stop_time = $time;
        end
      end
      if (irq && sweep_fatal_armed) begin
        sweep_fatal_armed = 0;
        sweep_stopped = 1;
        sweep_stop_cycle = longint'(cycle);
        sweep_stop_time = $time;
      end
    end
  end

  // Write one command entry at the software tail, without moving CMD_TAIL
  function automatic void sweep_put(logic [7:0] opcode, int unsigned tag, bit expect_done);
    longint unsigned entry;
    drv_expect_t expect_entry;
    entry = CMD_BASE + longint'(drv_cmd_tail) * 64;
    u_axi_mem.mem_fill(entry, 64, 8'h00);
    u_axi_mem.mem_write8(entry, opcode);
    u_axi_mem.mem_write8(entry + 1, 8'(CTX));
    u_axi_mem.mem_write32(entry + 4, tag);
    if (opcode == OP_OPEN) begin
      u_axi_mem.mem_write64(entry + 8, DPB_BASE);
      u_axi_mem.mem_write64(entry + 16, IBUF_BASE);
      u_axi_mem.mem_write32(entry + 24, SLOTS);
      u_axi_mem.mem_write32(entry + 28, slot_bytes);
      u_axi_mem.mem_write32(entry + 32, IBUF_BYTES);
    end else if (opcode == OP_DECODE) begin
      u_axi_mem.mem_write64(entry + 8, STREAM_BASE);
    end
    if (expect_done) begin
      expect_entry.ctx = CTX;
      expect_entry.tag = longint'(tag);
      expect_entry.opcode = int'(opcode);
      expect_entry.exp_status = ST_OK;
      drv_expect.push_back(expect_entry);
    end
    drv_cmd_tail = (drv_cmd_tail + 1) % SWEEP_CMD_ENTRIES;
  endfunction

  task automatic sweep_move_tail();
    sweep_tail_entry = drv_cmd_tail;
    u_axil.axil_write(REG_CMD_TAIL, drv_cmd_tail);
  endtask

  task automatic sweep_wait_retired(string label, output bit ok);
    int unsigned waited;
    waited = 0;
    while (drv_expect.size() != 0 && waited < SWEEP_WAIT_LIMIT) begin
      repeat (50) @(posedge clk);
      waited += 50;
      drv_cpl_poll();
    end
    ok = drv_expect.size() == 0;
    if (!ok)
      fail($sformatf("%s: %0d commands not retired after %0d cycles", label, drv_expect.size(),
                     waited));
  endtask

  task automatic sweep_wait_status(string label, int unsigned bit_index, output bit seen);
    logic [31:0] status;
    int unsigned waited;
    waited = 0;
    seen = 0;
    while (waited < SWEEP_WAIT_LIMIT) begin
      u_axil.axil_read(REG_STATUS, status);
      if (status[bit_index]) begin
        seen = 1;
        return;
      end
      repeat (10) @(posedge clk);
      waited += 10;
    end
    fail($sformatf("%s: STATUS 0x%0h, bit %0d not set after %0d cycles", label, status, bit_index,
                   waited));
  endtask

  // Watch the address channels while idle and check that neither ring index moves
  task automatic sweep_hold_quiet(string label, logic [31:0] head, logic [31:0] cpl_tail);
    logic [31:0] head_later;
    logic [31:0] cpl_tail_later;
    repeat (SWEEP_QUIET_CYCLES) @(posedge clk);
    u_axil.axil_read(REG_CMD_HEAD, head_later);
    u_axil.axil_read(REG_CPL_TAIL, cpl_tail_later);
    sweep_quiet = 0;
    if (head_later != head || cpl_tail_later != cpl_tail)
      fail($sformatf("%s: CMD_HEAD %0d to %0d and CPL_TAIL %0d to %0d while idle", label, head,
                     head_later, cpl_tail, cpl_tail_later));
  endtask

  // Check the port state when STATUS.IDLE has been read as set
  function automatic void sweep_check_idle(string label, int unsigned fetched);
    if (sweep_reads_outstanding != 0 || sweep_writes_outstanding != 0)
      fail($sformatf("%s: %0d reads and %0d writes outstanding at STATUS.IDLE", label,
                     sweep_reads_outstanding, sweep_writes_outstanding));
    if (sweep_cmd_reads != fetched)
      fail($sformatf("%s: %0d command reads on the bus, CMD_HEAD moved by %0d", label,
                     sweep_cmd_reads, fetched));
    if (sweep_reads_after_stop > SWEEP_READS_AFTER_STOP)
      fail($sformatf("%s: %0d command reads after the stop", label, sweep_reads_after_stop));
  endfunction

  // One step of the enable sweep: four commands, CTRL.ENABLE cleared after a delay, drain,
  // enable again and retire the rest
  task automatic enable_fetch_step(int unsigned step);
    string label;
    string verdict;
    int unsigned head_start;
    int unsigned dones_start;
    int unsigned errors_start;
    int unsigned fetched;
    logic [31:0] head_idle;
    logic [31:0] cpl_tail_idle;
    logic [31:0] head_end;
    longint idle_cycle;
    bit idle;
    bit ok;
    label = $sformatf("enable_fetch step %0d", step);
    errors_start = errors;
    head_start = drv_cmd_tail;
    dones_start = drv_dones.size();
    for (int k = 0; k < SWEEP_DECODES; k++)
      sweep_put(OP_DECODE, 1000 + step * SWEEP_DECODES + k, 1);
    sweep_cmd_reads = 0;
    sweep_reads_after_stop = 0;
    sweep_stopped = 0;
    sweep_clear_armed = 1;

    // Move the tail, then clear the enable after the step's delay
    sweep_move_tail();
    repeat (step) @(posedge clk);
    u_axil.axil_write(REG_CTRL, 32'h0);

    // Drain to STATUS.IDLE
    sweep_wait_status(label, 0, idle);
    if (!idle) finish_test();
    sweep_quiet = 1;
    idle_cycle = longint'(cycle);
    u_axil.axil_read(REG_CMD_HEAD, head_idle);
    u_axil.axil_read(REG_CPL_TAIL, cpl_tail_idle);
    checks++;
    fetched = (int'(head_idle) + SWEEP_CMD_ENTRIES - head_start) % SWEEP_CMD_ENTRIES;
    sweep_check_idle(label, fetched);
    if (fetched > SWEEP_DECODES)
      fail($sformatf("%s: CMD_HEAD moved by %0d past %0d new entries", label, fetched,
                     SWEEP_DECODES));
    if ((int'(cpl_tail_idle) + CPL_ENTRIES - int'(drv_cpl_head)) % CPL_ENTRIES != fetched)
      fail($sformatf("%s: %0d commands fetched, CPL_TAIL moved from %0d to %0d at STATUS.IDLE",
                     label, fetched, drv_cpl_head, cpl_tail_idle));
    drv_cpl_poll();
    if (drv_dones.size() - dones_start != fetched)
      fail($sformatf("%s: %0d DONE entries at STATUS.IDLE for %0d fetched commands", label,
                     drv_dones.size() - dones_start, fetched));
    sweep_hold_quiet(label, head_idle, cpl_tail_idle);

    // Enable again: the fetch resumes at CMD_HEAD and the rest retire
    u_axil.axil_write(REG_CTRL, 32'h1);
    sweep_wait_retired(label, ok);
    u_axil.axil_read(REG_CMD_HEAD, head_end);
    if (head_end != drv_cmd_tail || sweep_cmd_reads != SWEEP_DECODES)
      fail($sformatf("%s: CMD_HEAD %0d with CMD_TAIL %0d, %0d command reads for %0d entries",
                     label, head_end, drv_cmd_tail, sweep_cmd_reads, SWEEP_DECODES));
    verdict = errors == errors_start ? "passed" : "FAILED";
    $display(
        "tb_top: %s: CTRL.ENABLE cleared %0d cycles after CMD_TAIL, at cycle %0d (time %0t), %0d of %0d commands fetched, STATUS.IDLE at cycle %0d, %s",
        label, sweep_stop_cycle - sweep_tail_cycle, sweep_stop_cycle, sweep_stop_time, fetched,
        SWEEP_DECODES, idle_cycle, verdict);
    if (errors != errors_start) sweep_failed_steps++;
    if (!ok) finish_test();
  endtask

  task automatic enable_fetch_run();
    bit ok;
    drv_init(CMD_BASE, SWEEP_CMD_ENTRIES, CPL_BASE, CPL_ENTRIES);
    sweep_tail_entry = 0;
    sweep_put(OP_OPEN, 1, 1);
    sweep_move_tail();
    sweep_wait_retired("enable_fetch OPEN", ok);
    if (!ok) finish_test();
    for (int unsigned step = 0; step < SWEEP_STEPS; step++) enable_fetch_step(step);
    sweep_put(OP_CLOSE, 2, 1);
    sweep_move_tail();
    sweep_wait_retired("enable_fetch CLOSE", ok);
    $display("tb_top: enable_fetch: %0d steps, %0d failed a port check", SWEEP_STEPS,
             sweep_failed_steps);
  endtask

  // Reset at idle with a register access offered in the first cycle after reset, which the
  // register slave must take in the second cycle
  task automatic sweep_reset_access(string label, bit write_access);
    logic [31:0] data;
    logic [31:0] written;
    bit done;
    written = 32'(1 << IRQ_FATAL_BIT);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    done = 0;
    fork
      begin
        if (write_access) u_axil.axil_write(REG_IRQ_ENABLE, written);
        else u_axil.axil_read(REG_STATUS, data);
        done = 1;
      end
    join_none

    // The model raises its valids on the edge that releases the reset
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    checks++;
    if (!(write_access ? s_axil_awvalid && s_axil_wvalid : s_axil_arvalid))
      fail($sformatf("%s: the access is not offered in the first cycle after reset", label));
    if (s_axil_awready || s_axil_wready || s_axil_arready || m_axi_rready || m_axi_bready ||
        m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
      fail($sformatf("%s: a ready or valid is high in the first cycle after reset", label));
    @(negedge clk);
    if (!(write_access ? s_axil_awready && s_axil_wready : s_axil_arready))
      fail($sformatf("%s: the access is not taken in the second cycle after reset", label));
    wait (done);
    if (write_access) u_axil.axil_read(REG_IRQ_ENABLE, data);
    if (data != (write_access ? written : 32'h1))
      fail($sformatf("%s: %s 0x%0h after reset, expected 0x%0h", label, write_access ?
                     "IRQ_ENABLE reads back" : "STATUS reads", data, write_access ? written : 1));
  endtask

  // One step of the fatal sweep: the first completion write is answered SLVERR after a delay
  // that grows by one cycle per step, while the later commands are still being read
  task automatic fatal_fetch_step(int unsigned step);
    string label;
    string verdict;
    int unsigned errors_start;
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] irq_status;
    logic [31:0] head_idle;
    logic [31:0] cpl_tail_idle;
    longint idle_cycle;
    bit seen;
    label = $sformatf("fatal_fetch step %0d", step);
    errors_start = errors;
    drv_init(CMD_BASE, SWEEP_CMD_ENTRIES, CPL_BASE, CPL_ENTRIES);
    sweep_tail_entry = 0;
    sweep_put(OP_OPEN, 1, 0);
    for (int k = 0; k < SWEEP_FATAL_DECODES; k++) sweep_put(OP_DECODE, 100 + k, 0);

    // Fail the first completion write, with the response held back by the step's delay
    u_axi_mem.err_lo = CPL_BASE;
    u_axi_mem.err_hi = CPL_BASE + longint'(CPL_ENTRIES) * 32 - 1;
    u_axi_mem.err_range_resp = 2'b10;
    u_axi_mem.err_range_read_ids = '0;
    u_axi_mem.err_range_write_ids = '0;
    u_axi_mem.err_range_write_ids[WR_HOST_CPL] = 1'b1;
    u_axi_mem.err_range_once = 1;
    u_axi_mem.err_range_en = 1;
    u_axi_mem.b_delay[WR_HOST_CPL] = step;
    sweep_cmd_reads = 0;
    sweep_reads_after_stop = 0;
    sweep_stopped = 0;
    sweep_error_cycle = -1;
    sweep_fatal_armed = 1;
    sweep_move_tail();

    // Fatal status, then the drain to STATUS.IDLE
    sweep_wait_status(label, 1, seen);
    if (!seen) finish_test();
    sweep_wait_status(label, 0, seen);
    if (!seen) finish_test();
    sweep_quiet = 1;
    idle_cycle = longint'(cycle);
    u_axil.axil_read(REG_STATUS, status);
    u_axil.axil_read(REG_FATAL_INFO, info);
    u_axil.axil_read(REG_IRQ_STATUS, irq_status);
    u_axil.axil_read(REG_CMD_HEAD, head_idle);
    u_axil.axil_read(REG_CPL_TAIL, cpl_tail_idle);
    checks++;
    if (status[1:0] != 2'b11 || info[3:0] != 4'd2 || !irq_status[IRQ_FATAL_BIT] || !irq)
      fail($sformatf("%s: STATUS 0x%0h FATAL_INFO 0x%0h IRQ_STATUS 0x%0h irq %0b at STATUS.IDLE",
                     label, status, info, irq_status, irq));
    if (sweep_error_cycle < 0 || sweep_stop_cycle < sweep_error_cycle)
      fail($sformatf("%s: irq rose at cycle %0d, the error response came at cycle %0d", label,
                     sweep_stop_cycle, sweep_error_cycle));
    sweep_check_idle(label, int'(head_idle));
    if (cpl_tail_idle != 0)
      fail($sformatf("%s: CPL_TAIL %0d, the failing entry is 0", label, cpl_tail_idle));
    sweep_hold_quiet(label, head_idle, cpl_tail_idle);
    u_axi_mem.b_delay[WR_HOST_CPL] = 0;
    verdict = errors == errors_start ? "passed" : "FAILED";
    $display(
        "tb_top: %s: completion write answered SLVERR %0d cycles after CMD_TAIL, irq at cycle %0d (time %0t), %0d command entries read, STATUS.IDLE at cycle %0d, %s",
        label, sweep_error_cycle - sweep_tail_cycle, sweep_stop_cycle, sweep_stop_time,
        head_idle, idle_cycle, verdict);

    // Reset at idle, alternating a read and a write in the first cycle
    sweep_reset_access(label, step % 2 == 1);
    if (errors != errors_start) begin
      $display("tb_top: %s: FAILED after the reset", label);
      sweep_failed_steps++;
    end
  endtask

  task automatic fatal_fetch_run();
    bit ok;
    for (int unsigned step = 0; step < SWEEP_STEPS; step++) fatal_fetch_step(step);

    // The block runs commands again after the last reset
    drv_init(CMD_BASE, SWEEP_CMD_ENTRIES, CPL_BASE, CPL_ENTRIES);
    sweep_tail_entry = 0;
    sweep_put(OP_OPEN, 1, 1);
    for (int k = 0; k < SWEEP_DECODES; k++) sweep_put(OP_DECODE, 100 + k, 1);
    sweep_put(OP_CLOSE, 2, 1);
    sweep_move_tail();
    sweep_wait_retired("fatal_fetch after the last reset", ok);
    $display("tb_top: fatal_fetch: %0d steps, %0d failed a port check", SWEEP_STEPS,
             sweep_failed_steps);
  endtask

  task automatic sweep_run();
    ring_path = "";
    drv_verbose = 0;
    u_axi_mem.lat_min = SWEEP_LATENCY;
    u_axi_mem.lat_max = SWEEP_LATENCY;
    u_axi_mem.ready_pct = 100;
    u_axi_mem.valid_pct = 100;
    if (test_name == "enable_fetch") enable_fetch_run();
    else fatal_fetch_run();
  endtask

  // Bus invariants: writes inside the current jobs' buffers, every command retired once in order
  bind ntv_top ntv_tb_bus_check u_tb_bus_check (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp)
  );

  // Damaged input: one DECODE per access unit from a job list, and every output picture written
  // to a dump file at the response of its PIC entry, for dv/damage/check.py
  string jobs_path;
  string dump_path;
  int dump_fd = 0;
  int unsigned dumped = 0;
  int unsigned status_count[8];

  function automatic void dump_picture(int unsigned slot, longint unsigned entry);
    frame_t frame;
    longint unsigned map;
    int unsigned pages;
    int unsigned ctx;
    if (dump_fd == 0) return;
    ctx = int'(u_axi_mem.mem_read8(entry + 1));
    slot_dpb_base = dpb_of(ctx);
    frame = read_slot(slot);
    slot_dpb_base = DPB_BASE;
    pages = ((width_mbs + 1) / 2) * ((height_mbs + 1) / 2);
    map = dpb_of(ctx) + longint'(slot) * slot_bytes + longint'(pages) * PAGE_BYTES;
    $fwrite(dump_fd, "pic %0d tag %0d poc %0d slot %0d errmb %0d ctx %0d\nemap ", dumped,
            u_axi_mem.mem_read32(entry + 4), int'(u_axi_mem.mem_read32(entry + 8)), slot,
            u_axi_mem.mem_read32(entry + 12), ctx);
    for (int unsigned mb = 0; mb < width_mbs * height_mbs; mb++)
      $fwrite(dump_fd, "%02x", u_axi_mem.mem_read8(map + longint'(mb)));
    $fwrite(dump_fd, "\nyuv ");
    foreach (frame[i]) $fwrite(dump_fd, "%02x", frame[i]);
    $fwrite(dump_fd, "\n");
    dumped++;
  endfunction

  // Buffers of every context: the context under test keeps the single-context addresses
  function automatic longint unsigned dpb_of(int unsigned ctx);
    return ctx == CTX ? DPB_BASE : DPB_BASE + longint'(ctx) * 64'h40_0000;
  endfunction

  function automatic longint unsigned ibuf_of(int unsigned ctx);
    return ctx == CTX ? IBUF_BASE : IBUF_BASE + longint'(ctx) * longint'(IBUF_BYTES);
  endfunction

  task automatic damage_commands();
    int fd;
    int unsigned offset;
    int unsigned length;
    int unsigned tag;
    int open_slots;
    if (!$value$plusargs("open_slots=%d", open_slots)) open_slots = SLOTS;
    if (!$value$plusargs("jobs=%s", jobs_path)) jobs_path = "";
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "";
    fd = $fopen(jobs_path, "r");
    dump_fd = $fopen(dump_path, "w");
    if (fd == 0 || dump_fd == 0) begin
      fail($sformatf("cannot open the job list '%s' or the dump file '%s'", jobs_path, dump_path));
      finish_test();
    end
    cmd_open(CTX, DPB_BASE, open_slots, slot_bytes, IBUF_BASE, IBUF_BYTES, 1, ST_OK);
    while ($fscanf(fd, "%d %d %d", offset, length, tag) == 3)
      cmd_decode(CTX, STREAM_BASE + longint'(offset), length, tag, -1);
    $fclose(fd);
    // A FLUSH that completes an unpaired field ends CONCEALED, so its status is checked against
    // the model's DONE entries by the damage run instead
    cmd_flush(CTX, 2);
    cmd_close(CTX, 3, ST_OK);
  endtask

  // Bus errors: contexts 5 and 9 decode the stream beside the context under test, which reads
  // its own copy of it. One burst of the chosen client of that context is answered with an
  // error once its back end starts its third picture (parameter set writes from the start,
  // because a repeat equal to the stored parameter set need not be written). Then the context
  // is closed, opened again and decodes the whole stream.
  localparam longint unsigned BUSERR_STREAM = STREAM_BASE + 64'h100_0000;
  localparam int OTHER_CTX[2] = '{5, 9};
  string err_client;
  int unsigned err_resp = 2;
  int unsigned buserr_cycle = 0;

  task automatic buserr_inject(int unsigned length);
    longint unsigned low;
    longint unsigned high;
    bit is_write;
    int unsigned id;
    low = dpb_of(CTX);
    high = dpb_of(CTX) + longint'(SLOTS) * slot_bytes - 1;
    is_write = 0;
    case (err_client)
      "dma_read": begin
        id = RD_HOST_DMA;
        low = BUSERR_STREAM;
        high = BUSERR_STREAM + longint'(length) - 1;
      end
      "ps_read", "ps_write": begin
        id = err_client == "ps_read" ? RD_NAL_PS : WR_NAL_PS;
        is_write = err_client == "ps_write";
        low = ibuf_of(CTX);
        high = ibuf_of(CTX) + longint'(IBUF_RING_OFFSET) - 1;
      end
      "ring_read", "ring_write": begin
        id = err_client == "ring_read" ? RD_BECTL_REC : WR_MBSYN_REC;
        is_write = err_client == "ring_write";
        low = ibuf_of(CTX) + longint'(IBUF_RING_OFFSET);
        high = ibuf_of(CTX) + longint'(IBUF_BYTES) - 1;
      end
      "col_read": id = RD_MVP_COL;
      "refc_read": id = RD_REFC;
      "motion_write": begin
        id = WR_MVP_MOTION;
        is_write = 1;
      end
      "pixel_write": begin
        id = WR_DBF_PIXEL;
        is_write = 1;
      end
      "desc_write": begin
        id = WR_DPB_DESC;
        is_write = 1;
      end
      "watchdog_itq", "watchdog_inter": begin
        watchdog_inject();
        return;
      end
      default: begin
        fail($sformatf("unknown +err_client=%s", err_client));
        return;
      end
    endcase

    // Wait for the back end to start the third picture of the context under test
    if (err_client != "ps_write") begin
      do @(posedge clk);
      while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == CTX &&
               u_dut.sync.pic.serial >= 3));
    end
    u_axi_mem.err_lo = low;
    u_axi_mem.err_hi = high;
    u_axi_mem.err_range_resp = 2'(err_resp);
    u_axi_mem.err_range_read_ids = '0;
    u_axi_mem.err_range_write_ids = '0;
    if (is_write) u_axi_mem.err_range_write_ids[id] = 1'b1;
    else u_axi_mem.err_range_read_ids[id] = 1'b1;
    u_axi_mem.err_range_once = 1;
    u_axi_mem.err_range_en = 1;
    buserr_cycle = int'(cycle);
    $display("tb_top: buserr: %s of context %0d armed with response %0d at cycle %0d", err_client,
             CTX, err_resp, cycle);
  endtask

  // Fault hook for the back end watchdog: hold one stage's ready low while it holds a macroblock
  // of the third picture of the context under test, until the back end abandons the picture
  task automatic watchdog_inject();
    int unsigned step;
    int unsigned held;
    longint since_pulse;
    step = err_client == "watchdog_itq" ? 3 : 4;
    do @(posedge clk);
    while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == CTX && u_dut.sync.pic.serial >= 3));
    do @(posedge clk);
    while (!(u_dut.sync.dbf_pulse && u_dut.sync.step_valid[step-1]));
    // Force the ready after the edge, because a force in the same time step as the pulse edge
    // hides that pulse from the flops but not from the sampled assertions
    @(negedge clk);
    buserr_cycle = int'(cycle);
    $display("tb_top: stage stall: holding the ready of step %0d low from cycle %0d", step, cycle);
    if (step == 3) force u_dut.sync.itq_ready = 1'b0;
    else force u_dut.sync.inter_ready = 1'b0;
    held = 0;
    while (!u_dut.sync.flush && held < 3 * BE_WATCHDOG_CYCLES) begin
      @(posedge clk);
      held++;
    end
    if (step == 3) release u_dut.sync.itq_ready;
    else release u_dut.sync.inter_ready;
    // The watchdog restarts on the last pulse and counts every cycle after it, so the flush is
    // due 65,536 cycles later. One cycle is allowed for sampling.
    since_pulse = longint'(cycle) - last_pulse;
    if (held >= 3 * BE_WATCHDOG_CYCLES) fail("stage stall: the back end did not abandon the picture");
    else if (since_pulse < longint'(BE_WATCHDOG_CYCLES) - 1)
      fail($sformatf("stage stall: the picture was abandoned %0d cycles after the last pulse",
                     since_pulse));
    else
      $display("tb_top: stage stall: picture abandoned %0d cycles after the last pulse, at cycle %0d",
               since_pulse, cycle);
  endtask

  task automatic buserr_commands(int length);
    int fd;
    int unsigned offset;
    int unsigned size;
    int unsigned tag;
    int unsigned offsets[$];
    int unsigned sizes[$];
    int unsigned tags[$];
    if (!$value$plusargs("jobs=%s", jobs_path)) jobs_path = "";
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "";
    if (!$value$plusargs("err_client=%s", err_client)) err_client = "";
    void'($value$plusargs("err_resp=%d", err_resp));
    region_mode = $test$plusargs("err_region");
    fd = $fopen(jobs_path, "r");
    dump_fd = $fopen(dump_path, "w");
    if (fd == 0 || dump_fd == 0) begin
      fail($sformatf("cannot open the job list '%s' or the dump file '%s'", jobs_path, dump_path));
      finish_test();
    end
    while ($fscanf(fd, "%d %d %d", offset, size, tag) == 3) begin
      offsets.push_back(offset);
      sizes.push_back(size);
      tags.push_back(tag);
    end
    $fclose(fd);
    for (int i = 0; i < length; i++)
      u_axi_mem.mem_write8(BUSERR_STREAM + longint'(i), u_axi_mem.mem_read8(STREAM_BASE + longint'(i)));
    if (region_mode) begin
      region_commands(length, offsets, sizes, tags);
      return;
    end

    // Three contexts, one access unit of each in turn
    cmd_open(CTX, dpb_of(CTX), SLOTS, slot_bytes, ibuf_of(CTX), IBUF_BYTES, 2001, ST_OK);
    foreach (OTHER_CTX[i])
      cmd_open(OTHER_CTX[i], dpb_of(OTHER_CTX[i]), SLOTS, slot_bytes, ibuf_of(OTHER_CTX[i]),
               IBUF_BYTES, OTHER_CTX[i] * 1000 + 1, ST_OK);
    fork
      buserr_inject(length);
    join_none
    foreach (offsets[k]) begin
      foreach (OTHER_CTX[i])
        cmd_decode(OTHER_CTX[i], STREAM_BASE + longint'(offsets[k]), sizes[k],
                   OTHER_CTX[i] * 1000 + tags[k], ST_OK);
      cmd_decode(CTX, BUSERR_STREAM + longint'(offsets[k]), sizes[k], CTX * 1000 + tags[k], -1);
    end

    // The context works again after CLOSE and OPEN
    cmd_close(CTX, 2002, ST_OK);
    cmd_open(CTX, dpb_of(CTX), SLOTS, slot_bytes, ibuf_of(CTX), IBUF_BYTES, 2003, ST_OK);
    cmd_decode(CTX, BUSERR_STREAM, length, 2999, ST_OK);
    cmd_flush(CTX, 2004, ST_OK);
    foreach (OTHER_CTX[i]) cmd_flush(OTHER_CTX[i], OTHER_CTX[i] * 1000 + 2, ST_OK);
    cmd_close(CTX, 2005, ST_OK);
    foreach (OTHER_CTX[i]) cmd_close(OTHER_CTX[i], OTHER_CTX[i] * 1000 + 3, ST_OK);
  endtask

  // Exactly one job of the context under test ends BUS_ERROR. A later job may end OK, because
  // the stream repeats its parameter sets at every IDR picture.
  function automatic void buserr_summary();
    int errors_seen;
    int aborted;
    int expected;
    if (region_mode) begin
      region_summary();
      return;
    end
    expected = (err_client == "watchdog_itq" || err_client == "watchdog_inter") ? ST_TIMEOUT :
        ST_BUS_ERROR;
    errors_seen = 0;
    aborted = 0;
    foreach (drv_dones[i]) begin
      if (drv_dones[i].ctx != CTX || drv_dones[i].tag < 2100 || drv_dones[i].tag >= 2999) continue;
      if (drv_dones[i].status == expected) errors_seen++;
      else if (errors_seen > 0 && drv_dones[i].status == ST_ABORTED) aborted++;
      else if (expected == ST_TIMEOUT && errors_seen == 0 && drv_dones[i].status != ST_OK)
        fail($sformatf("DONE tag=%0d of context %0d ended %s before the watchdog", drv_dones[i].tag,
                       CTX, drv_status_name(drv_dones[i].status)));
    end
    if (errors_seen != 1)
      fail($sformatf("%0d jobs of context %0d ended %s, expected 1", errors_seen, CTX,
                     drv_status_name(expected)));
    $display("tb_top: buserr: %0d %s and %0d ABORTED jobs of context %0d", errors_seen,
             drv_status_name(expected), aborted, CTX);
  endfunction

  // Failing regions (+err_region): every burst of the chosen client of context 2 into its region
  // is answered with the error response while the region fails, as a failing memory would. The
  // region fails from the back end's third picture of context 2 (parameter set writes from the
  // start) until the first data beat of the next command of the context that starts after the
  // fence. Until that beat the command has no byte of its stream, so every burst failed in
  // between belongs to the jobs that the fence ends. The bitstream client is the exception. It
  // fails on the buffers of the jobs read before the first error for ever, and a job started
  // after the fence reads another buffer. Each old job reads its access unit from a buffer of
  // its own, one megabyte apart, so that a stream burst names its job.
  localparam longint unsigned REGION_STREAM = STREAM_BASE + 64'h200_0000;
  localparam int unsigned REGION_JOB_SHIFT = 20;
  localparam int unsigned REGION_OLD_JOBS = 4;
  localparam int unsigned REGION_DMA_HOLD = 3000;
  localparam int unsigned REGION_NEW_TAG = 2500;
  bit region_mode = 0;
  bit region_open = 0;
  bit region_write = 0;
  int unsigned region_id = 0;
  longint unsigned region_low = 0;
  longint unsigned region_high = 0;
  int unsigned region_length = 0;

  // Seed options: a later start, the PPS records alone, and the memory's ready chance
  localparam int unsigned PPS_STORE_OFFSET = 32'h1_0000;
  int unsigned region_delay = 0;
  bit region_pps_only = 0;

  // Part of each slot that fails: 1 pages only, 2 error map only, 0 all of it
  int unsigned region_slot_part = 0;
  int unsigned region_failed = 0;
  int unsigned region_stale = 0;
  longint unsigned region_armed_cycle = 0;
  longint unsigned region_error_cycle = 0;
  longint unsigned region_start_cycle = 0;
  longint unsigned region_close_cycle = 0;

  // Fences of context 2, seen on the context reset interface
  int unsigned region_fences = 0;
  longint unsigned fence_start_cycle = 0;
  longint unsigned fence_end_cycle = 0;
  bit fence_req_last = 0;
  int unsigned fence_ctx_last = 0;

  // Stream buffer that the next command of the context reads: an old job's number or NEW_BLOCK
  localparam int NEW_BLOCK = 99;
  int region_start_block = -1;
  int region_last_block = -1;
  longint unsigned old_first_read[REGION_OLD_JOBS];

  // Outstanding bursts per ID, each marked with whether it touches context 2's buffers
  bit read_of_ctx[1<<AXI_ID_W][$];
  bit write_of_ctx[1<<AXI_ID_W][$];
  int dma_blocks[$];
  int unsigned ctx_outstanding = 0;

  // Old job of a stream burst of context 2, NEW_BLOCK for the new DECODE, -1 for none
  function automatic int stream_block(longint unsigned address);
    if (address + 64 > REGION_STREAM && address < REGION_STREAM + longint'(region_length) + 64)
      return NEW_BLOCK;
    if (address < BUSERR_STREAM) return -1;
    if (address >= BUSERR_STREAM + (longint'(REGION_OLD_JOBS) << REGION_JOB_SHIFT)) return -1;
    return int'((address - BUSERR_STREAM) >> REGION_JOB_SHIFT);
  endfunction

  function automatic bit region_hit(longint unsigned address);
    int unsigned in_slot;
    int unsigned map_offset;
    if (address + 63 < region_low || address > region_high) return 0;
    if (region_slot_part == 0) return 1;
    in_slot = int'((address - dpb_of(CTX)) % longint'(slot_bytes));
    map_offset = ((width_mbs + 1) / 2) * ((height_mbs + 1) / 2) * PAGE_BYTES;
    return region_slot_part == 1 ? in_slot < map_offset : in_slot >= map_offset;
  endfunction

  function automatic bit of_context(longint unsigned address);
    int block;
    block = stream_block(address);
    return (address >= ibuf_of(CTX) && address < ibuf_of(CTX) + longint'(IBUF_BYTES)) ||
        (address >= dpb_of(CTX) && address < dpb_of(CTX) + longint'(SLOTS) * slot_bytes) ||
        (block >= 0 && block != NEW_BLOCK && block != region_start_block);
  endfunction

  // Point the memory model's error range at the offered burst of the client, if it fails. The
  // address is stable from the previous edge, and the model picks the response at the next.
  always @(negedge clk) begin
    longint unsigned address;
    bit offered;
    if (region_mode) begin
      offered = region_write ? m_axi_awvalid && int'(m_axi_awid) == region_id :
          m_axi_arvalid && int'(m_axi_arid) == region_id;
      address = region_write ? longint'(m_axi_awaddr) : longint'(m_axi_araddr);
      u_axi_mem.err_lo = address;
      u_axi_mem.err_hi = address;
      u_axi_mem.err_range_en = region_open && offered && region_hit(address);
    end
  end

  // Note a burst of the old jobs that comes after the next command has started
  function automatic void region_stale_burst(string kind, int unsigned id, longint unsigned address);
    region_stale++;
    fail($sformatf("region: %s of ID %0d at 0x%0h for context %0d after its next command started, cycle %0d",
                   kind, id, address, CTX, cycle));
  endfunction

  // Find the first stream burst of a command that starts after the fence
  function automatic void region_stream_read(longint unsigned address);
    int block;
    block = stream_block(address);
    if (block < 0) return;
    if (block != NEW_BLOCK && old_first_read[block] == 0) old_first_read[block] = cycle;
    if (region_error_cycle == 0) begin
      if (block != NEW_BLOCK && block > region_last_block) region_last_block = block;
      return;
    end
    if (region_start_cycle != 0 || (block != NEW_BLOCK && block <= region_last_block)) return;
    region_start_cycle = cycle;
    region_start_block = block;
    $display("tb_top: region: the next command of context %0d reads its stream (%s) at cycle %0d, %0d bursts of the context outstanding",
             CTX, block == NEW_BLOCK ? "new DECODE" : $sformatf("old job %0d", block), cycle,
             ctx_outstanding);
    if (ctx_outstanding != 0)
      fail($sformatf("region: the next command of context %0d started with %0d of its bursts outstanding",
                     CTX, ctx_outstanding));
  endfunction

  // Track bursts of context 2, the first error and the first data of the next command
  always @(posedge clk) begin
    bit mine;
    if (region_mode && rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        if (int'(m_axi_arid) == RD_HOST_DMA) begin
          region_stream_read(longint'(m_axi_araddr));
          dma_blocks.push_back(stream_block(longint'(m_axi_araddr)));
        end
        mine = of_context(longint'(m_axi_araddr));
        read_of_ctx[m_axi_arid].push_back(mine);
        if (mine && (region_start_cycle != 0 || fence_end_cycle != 0) && region_close_cycle == 0)
          region_stale_burst("read", int'(m_axi_arid), longint'(m_axi_araddr));
        if (mine) ctx_outstanding++;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        mine = of_context(longint'(m_axi_awaddr));
        write_of_ctx[m_axi_awid].push_back(mine);
        if (mine && (region_start_cycle != 0 || fence_end_cycle != 0) && region_close_cycle == 0)
          region_stale_burst("write", int'(m_axi_awid), longint'(m_axi_awaddr));
        if (mine) ctx_outstanding++;
      end

      // Read data: the first beat of the next command's stream ends the failing region
      if (m_axi_rvalid && m_axi_rready) begin
        if (int'(m_axi_rid) == RD_HOST_DMA && dma_blocks.size() > 0 && region_start_cycle != 0 &&
            dma_blocks[0] == region_start_block && region_close_cycle == 0) begin
          region_close_cycle = cycle;
          if (err_client != "dma_read") region_open = 0;
          u_axi_mem.r_delay[RD_HOST_DMA] = 0;
          $display("tb_top: region: first data of the next command at cycle %0d, region %s", cycle,
                   region_open ? "still fails" : "stops failing");
        end
        if (m_axi_rlast) begin
          if (m_axi_rresp != 2'b00) region_error(int'(m_axi_rid), 0);
          if (read_of_ctx[m_axi_rid].size() > 0 && read_of_ctx[m_axi_rid].pop_front())
            ctx_outstanding--;
          if (int'(m_axi_rid) == RD_HOST_DMA && dma_blocks.size() > 0) void'(dma_blocks.pop_front());
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != 2'b00) region_error(int'(m_axi_bid), 1);
        if (write_of_ctx[m_axi_bid].size() > 0 && write_of_ctx[m_axi_bid].pop_front())
          ctx_outstanding--;
      end

      // Count the fences of the context; the first must end with none of its bursts outstanding
      if (u_dut.ctxrst.req && !fence_req_last && int'(u_dut.ctxrst.ctx) == CTX) begin
        region_fences++;
        if (fence_start_cycle == 0) fence_start_cycle = cycle;
        $display("tb_top: region: fence %0d of context %0d begins at cycle %0d", region_fences, CTX,
                 cycle);
      end
      if (!u_dut.ctxrst.req && fence_req_last && fence_ctx_last == CTX && fence_end_cycle == 0) begin
        fence_end_cycle = cycle;
        $display("tb_top: region: fence of context %0d ends at cycle %0d with %0d of its bursts outstanding",
                 CTX, cycle, ctx_outstanding);
        if (ctx_outstanding != 0)
          fail($sformatf("region: the fence of context %0d ended with %0d of its bursts outstanding",
                         CTX, ctx_outstanding));
      end
      fence_req_last = u_dut.ctxrst.req;
      fence_ctx_last = int'(u_dut.ctxrst.ctx);
    end
  end

  // Count a failed burst. The first one narrows a failing stream to the jobs read so far and
  // holds back stream data for a while, so that old requests still waiting for the port meet a
  // failing region.
  function automatic void region_error(int unsigned id, bit is_write);
    region_failed++;
    if (region_error_cycle != 0) return;
    region_error_cycle = cycle;
    u_axi_mem.r_delay[RD_HOST_DMA] = REGION_DMA_HOLD;
    if (err_client == "dma_read")
      region_high = BUSERR_STREAM + (longint'(region_last_block + 1) << REGION_JOB_SHIFT) - 1;
    $display("tb_top: region: first error response (%s ID %0d) at cycle %0d, old jobs up to %0d have read their stream",
             is_write ? "write" : "read", id, cycle, region_last_block);
  endfunction

  task automatic region_inject();
    region_low = dpb_of(CTX);
    region_high = dpb_of(CTX) + longint'(SLOTS) * slot_bytes - 1;
    region_slot_part = 0;
    region_write = 0;
    case (err_client)
      "dma_read": begin
        region_id = RD_HOST_DMA;
        region_low = BUSERR_STREAM;
        region_high = BUSERR_STREAM + (longint'(REGION_OLD_JOBS) << REGION_JOB_SHIFT) - 1;
      end
      "ps_read", "ps_write": begin
        region_id = err_client == "ps_read" ? RD_NAL_PS : WR_NAL_PS;
        region_write = err_client == "ps_write";
        region_low = ibuf_of(CTX) + (region_pps_only ? longint'(PPS_STORE_OFFSET) : 0);
        region_high = ibuf_of(CTX) + longint'(IBUF_RING_OFFSET) - 1;
      end
      "ring_read", "ring_write": begin
        region_id = err_client == "ring_read" ? RD_BECTL_REC : WR_MBSYN_REC;
        region_write = err_client == "ring_write";
        region_low = ibuf_of(CTX) + longint'(IBUF_RING_OFFSET);
        region_high = ibuf_of(CTX) + longint'(IBUF_BYTES) - 1;
      end
      "col_read": region_id = RD_MVP_COL;
      "refc_read": region_id = RD_REFC;
      "motion_write": begin
        region_id = WR_MVP_MOTION;
        region_write = 1;
      end
      "pixel_write", "emap_write": begin
        region_id = WR_DBF_PIXEL;
        region_write = 1;
        region_slot_part = err_client == "pixel_write" ? 1 : 2;
      end
      "desc_write": begin
        region_id = WR_DPB_DESC;
        region_write = 1;
      end
      default: begin
        fail($sformatf("unknown +err_client=%s for a failing region", err_client));
        return;
      end
    endcase

    // Wait for the back end to start the third picture of the context under test. Parameter
    // sets are written and read back at the first slice of the stream only, because the other
    // pictures repeat them unchanged.
    if (err_client != "ps_write" && err_client != "ps_read") begin
      do @(posedge clk);
      while (!(u_dut.sync.pic_start && int'(u_dut.sync.pic.ctx) == CTX &&
               u_dut.sync.pic.serial >= 3));
    end
    // A later start would miss the old streams, which are read well ahead of the back end
    if (err_client != "dma_read") repeat (region_delay) @(posedge clk);
    u_axi_mem.err_range_resp = 2'(err_resp);
    u_axi_mem.err_range_read_ids = '0;
    u_axi_mem.err_range_write_ids = '0;
    if (region_write) u_axi_mem.err_range_write_ids[region_id] = 1'b1;
    else u_axi_mem.err_range_read_ids[region_id] = 1'b1;
    u_axi_mem.err_range_once = 0;
    region_open = 1;
    region_armed_cycle = cycle;
    buserr_cycle = int'(cycle);
    $display("tb_top: region: %s of context %0d fails with response %0d from cycle %0d", err_client,
             CTX, err_resp, cycle);
  endtask

  function automatic bit old_jobs_pending();
    foreach (drv_expect[i]) if (drv_expect[i].ctx == CTX) return 1;
    return 0;
  endfunction

  // Old jobs of context 2 beside contexts 5 and 9, its last two back to back so that the front
  // end runs one of its pictures ahead, then after the first error a DECODE of the whole stream
  // from a new copy and a FLUSH, then the rest of the other contexts' jobs
  task automatic region_commands(int length, int unsigned offsets[$], int unsigned sizes[$],
                                 int unsigned tags[$]);
    region_length = length;
    void'($value$plusargs("region_delay=%d", region_delay));
    region_pps_only = $test$plusargs("region_pps");
    void'($value$plusargs("region_ready=%d", u_axi_mem.ready_pct));
    foreach (old_first_read[k]) old_first_read[k] = 0;
    for (int i = 0; i < length; i++)
      u_axi_mem.mem_write8(REGION_STREAM + longint'(i), u_axi_mem.mem_read8(STREAM_BASE + longint'(i)));
    foreach (offsets[k]) begin
      if (k >= REGION_OLD_JOBS) break;
      for (int unsigned i = 0; i < sizes[k]; i++)
        u_axi_mem.mem_write8(BUSERR_STREAM + (longint'(k) << REGION_JOB_SHIFT) + longint'(i),
                             u_axi_mem.mem_read8(STREAM_BASE + longint'(offsets[k]) + longint'(i)));
    end
    cmd_open(CTX, dpb_of(CTX), SLOTS, slot_bytes, ibuf_of(CTX), IBUF_BYTES, 2001, ST_OK);
    foreach (OTHER_CTX[i])
      cmd_open(OTHER_CTX[i], dpb_of(OTHER_CTX[i]), SLOTS, slot_bytes, ibuf_of(OTHER_CTX[i]),
               IBUF_BYTES, OTHER_CTX[i] * 1000 + 1, ST_OK);
    fork
      region_inject();
    join_none

    // Write no old job of context 2 once the region has failed
    foreach (offsets[k]) begin
      if (k >= REGION_OLD_JOBS) break;
      if (k == REGION_OLD_JOBS - 1 && region_error_cycle == 0)
        cmd_decode(CTX, BUSERR_STREAM + (longint'(k) << REGION_JOB_SHIFT), sizes[k], CTX * 1000 + tags[k], -1);
      foreach (OTHER_CTX[i])
        cmd_decode(OTHER_CTX[i], STREAM_BASE + longint'(offsets[k]), sizes[k],
                   OTHER_CTX[i] * 1000 + tags[k], ST_OK);
      if (k < REGION_OLD_JOBS - 1 && region_error_cycle == 0)
        cmd_decode(CTX, BUSERR_STREAM + (longint'(k) << REGION_JOB_SHIFT), sizes[k], CTX * 1000 + tags[k], -1);
    end

    // Write the new DECODE as soon as the first error response shows, or once every old job has
    // retired without one
    while (region_error_cycle == 0 && old_jobs_pending()) @(posedge clk);
    if (region_error_cycle == 0) begin
      fail($sformatf("region: %s never failed", err_client));
      region_open = 0;
    end
    cmd_decode(CTX, REGION_STREAM, length, REGION_NEW_TAG, ST_OK);
    cmd_flush(CTX, REGION_NEW_TAG + 1, ST_OK);
    $display("tb_top: region: new DECODE written at cycle %0d, %0d cycles after the first error",
             cycle, cycle - region_error_cycle);

    // Contexts 5 and 9 go on to the end of the stream
    foreach (offsets[k]) begin
      if (k < REGION_OLD_JOBS) continue;
      foreach (OTHER_CTX[i])
        cmd_decode(OTHER_CTX[i], STREAM_BASE + longint'(offsets[k]), sizes[k],
                   OTHER_CTX[i] * 1000 + tags[k], ST_OK);
    end
    foreach (OTHER_CTX[i]) cmd_flush(OTHER_CTX[i], OTHER_CTX[i] * 1000 + 2, ST_OK);
    cmd_close(CTX, REGION_NEW_TAG + 2, ST_OK);
    foreach (OTHER_CTX[i]) cmd_close(OTHER_CTX[i], OTHER_CTX[i] * 1000 + 3, ST_OK);
  endtask

  // Of the old jobs that started before the fence, one ends BUS_ERROR, the later ones ABORTED and
  // the earlier ones OK or ABORTED. A job that starts after the fence, and every command written
  // after the first error, must not end BUS_ERROR, ABORTED or TIMEOUT.
  function automatic void region_summary();
    int errors_seen;
    int aborted;
    int unsigned job;
    bit after_fence;
    errors_seen = 0;
    aborted = 0;
    foreach (drv_dones[i]) begin
      if (drv_dones[i].ctx != CTX || drv_dones[i].tag < 2100) continue;
      if (drv_dones[i].tag >= REGION_NEW_TAG) begin
        if (drv_dones[i].status != ST_OK)
          fail($sformatf("region: DONE tag=%0d of context %0d, written after the first error, ended %s, expected OK",
                         drv_dones[i].tag, CTX, drv_status_name(drv_dones[i].status)));
        continue;
      end
      job = int'(drv_dones[i].tag) - 2100;
      after_fence = region_start_cycle != 0 && job < REGION_OLD_JOBS &&
          old_first_read[job] >= region_start_cycle;
      $display("tb_top: region: old job tag=%0d ended %s, %s", drv_dones[i].tag,
               drv_status_name(drv_dones[i].status), after_fence ? "started after the fence" :
               "started before the fence");
      if (after_fence) begin
        if (drv_dones[i].status inside {ST_BUS_ERROR, ST_ABORTED, ST_TIMEOUT})
          fail($sformatf("region: old job tag=%0d of context %0d started after the fence and ended %s",
                         drv_dones[i].tag, CTX, drv_status_name(drv_dones[i].status)));
      end else if (drv_dones[i].status == ST_BUS_ERROR) begin
        errors_seen++;
      end else if (drv_dones[i].status == ST_ABORTED) begin
        aborted++;
      end else if (errors_seen > 0 || drv_dones[i].status != ST_OK) begin
        fail($sformatf("region: old job tag=%0d of context %0d ended %s, expected %s",
                       drv_dones[i].tag, CTX, drv_status_name(drv_dones[i].status),
                       errors_seen > 0 ? "ABORTED" : "OK or ABORTED"));
      end
    end
    if (errors_seen != 1)
      fail($sformatf("region: %0d old jobs of context %0d ended BUS_ERROR, expected 1", errors_seen,
                     CTX));
    if (region_start_cycle == 0) fail("region: no command of the context started after the fence");
    if (region_fences != 1)
      fail($sformatf("region: context %0d was fenced %0d times, expected once", CTX, region_fences));
    checks++;
    $display("tb_top: region: %s armed at cycle %0d, first error at %0d, fence from %0d to %0d, next command read at %0d, first data at %0d",
             err_client, region_armed_cycle, region_error_cycle, fence_start_cycle, fence_end_cycle,
             region_start_cycle, region_close_cycle);
    $display("tb_top: region: %0d failed bursts, %0d BUS_ERROR and %0d ABORTED old jobs, %0d old bursts after the next command started",
             region_failed, errors_seen, aborted, region_stale);
  endfunction

  // Print the DONE statuses; a decode must end OK, CONCEALED or UNSUPPORTED
  function automatic void damage_summary();
    string line;
    foreach (drv_dones[i]) begin
      status_count[drv_dones[i].status%8]++;
      if (test_name == "damage" &&
          drv_dones[i].status inside {ST_BUS_ERROR, ST_TIMEOUT, ST_ABORTED, ST_BAD_COMMAND})
        fail($sformatf("DONE tag=%0d status %s on damaged input", drv_dones[i].tag,
                       drv_status_name(drv_dones[i].status)));
    end
    $display("tb_top: fence: req %0d ctx %0d, done from nal %0d dpb %0d mbsyn %0d back end %0d",
             u_dut.ctxrst.req, u_dut.ctxrst.ctx, u_dut.ctxrst.nal_done, u_dut.ctxrst.dpb_done,
             u_dut.ctxrst.mbsyn_done, u_dut.ctxrst.be_done);
    line = "tb_top: damage: statuses";
    for (int status = 0; status < 7; status++)
      line = {line, $sformatf(" %s=%0d", drv_status_name(status), status_count[status])};
    $display("%s, %0d pictures dumped", line, dumped);
    if (dump_fd != 0) begin
      $fwrite(dump_fd, "ring");
      foreach (ring_words[i]) $fwrite(dump_fd, " %h", ring_words[i]);
      $fwrite(dump_fd, "\n");
      $fclose(dump_fd);
    end
    checks += dumped;
  endfunction

  // Test sequence
  initial begin
    int length;
    bit ok;
    int unsigned frame_bytes;
    if (!$value$plusargs("test=%s", test_name)) test_name = "qcif_ip";
    if (!$value$plusargs("stream=%s", stream_path)) stream_path = "";
    if (!$value$plusargs("ffmpeg=%s", ffmpeg_path)) ffmpeg_path = "";
    if (!$value$plusargs("model=%s", model_path)) model_path = "";
    if (!$value$plusargs("before=%s", before_path)) before_path = "";
    if (!$value$plusargs("motion=%s", motion_path)) motion_path = "";
    if (!$value$plusargs("ring=%s", ring_path)) ring_path = "";
    if (!$value$plusargs("completions=%s", completions_path)) completions_path = "";
    if (!$value$plusargs("plan=%s", plan_path)) plan_path = "";
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("timeout=%d", timeout_cycles));
    void'($value$plusargs("stall=%d", stall_cycles));
    void'($value$plusargs("ibuf_bytes=%d", ibuf_bytes));
    if ($test$plusargs("field_layout")) frame_mbs_only = 0;
    if ($test$plusargs("monochrome")) monochrome = 1;
    width_mbs  = (width + 15) / 16;
    height_mbs = (height + 15) / 16;
    if ($value$plusargs("coded_height=%d", coded_lines)) height_mbs = coded_lines / 16;
    slot_bytes = ((width_mbs + 1) / 2) * ((height_mbs + 1) / 2) * PAGE_BYTES + 64 * 1024;
    $display("tb_top: test %s, stream %s, %0dx%0d", test_name, stream_path, width, height);

    // Expected pictures
    frame_bytes = width * height * 3 / 2;
    dump_mode = test_name == "damage" || test_name == "buserr";
    plan_mode = test_name == "plan";
    sweep_mode = test_name == "enable_fetch" || test_name == "fatal_fetch";
    if (!dump_mode && !plan_mode && !sweep_mode && load_frames(ffmpeg_path, frame_bytes, ffmpeg_frames) <= 0)
      fail($sformatf("cannot read ffmpeg frames from '%s'", ffmpeg_path));
    if (model_path != "" && load_frames(model_path, frame_bytes, model_frames) <= 0)
      fail($sformatf("cannot read model frames from '%s'", model_path));
    frame_bytes = width_mbs * height_mbs * 384;
    if (before_path != "" && load_frames(before_path, frame_bytes, before_frames) <= 0)
      fail($sformatf("cannot read model frames before deblocking from '%s'", before_path));
    if (motion_path != "") load_motion(motion_path);
    if (completions_path != "") load_completions(completions_path);
    if (concealed_mode) ffmpeg_frames = model_frames;
    $display("tb_top: %0d ffmpeg frames, %0d model frames", ffmpeg_frames.size(),
             model_frames.size());

    // Check the untiling against an image tiled by an independent script
    if (test_name == "selfcheck") begin
      string image_path;
      longint unsigned slot_base;
      int mismatches;
      if (!$value$plusargs("slot_image=%s", image_path)) image_path = "";
      slot_base = DPB_BASE + longint'(slot_bytes);
      if (u_axi_mem.mem_load_file(slot_base, image_path) <= 0) begin
        fail($sformatf("cannot load the slot image '%s'", image_path));
      end else if (ffmpeg_frames.size() > 3) begin
        checks++;
        void'(compare_frame("tiled frame 3", read_slot(1), ffmpeg_frames[3], width, height));
        u_axi_mem.mem_write8(slot_base + 2048 + 1024 + 64 * 3 + 16 + 5, u_axi_mem.mem_read8(
                             slot_base + 2048 + 1024 + 64 * 3 + 16 + 5) ^ 8'h01);
        mismatches =
            compare_frame("corrupted frame 3", read_slot(1), ffmpeg_frames[3], width, height, 0);
        checks++;
        if (mismatches != 1) fail($sformatf("one corrupted sample shows as %0d", mismatches));
      end
      finish_test();
    end

    // Write responses held back per ID, so that a PIC entry can overtake its picture's writes
    if (test_name == "bdelay") begin
      for (int id = 0; id < (1 << AXI_ID_W); id++) u_axi_mem.b_delay[id] = (id * 97) % 600;
    end

    // Reset with the memory model
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    fork
      watchdog();
      check_pictures();
    join_none

    // The enable and fatal sweeps need no stream
    if (sweep_mode) begin
      sweep_run();
      finish_test();
    end

    // Multi-context plans bring their own streams and commands
    if (plan_mode) begin
      plan_run();
      finish_test();
    end

    length = u_axi_mem.mem_load_file(STREAM_BASE, stream_path);
    if (length <= 0) begin
      fail($sformatf("cannot load stream '%s'", stream_path));
      finish_test();
    end

    if (test_name == "few_slots" || test_name == "ref_slots" || test_name == "close_waiting") begin
      run_slot_case(length);
      finish_test();
    end

    drv_init(CMD_BASE, CMD_ENTRIES, CPL_BASE, CPL_ENTRIES);
    fork
      drv_cpl_monitor();
    join_none
    if (test_name == "damage") begin
      damage_commands();
    end else if (test_name == "buserr") begin
      buserr_commands(length);
    end else begin
      cmd_open(CTX, DPB_BASE, SLOTS, slot_bytes, IBUF_BASE, ibuf_bytes, 1, ST_OK);
      cmd_decode(CTX, STREAM_BASE, length, 77, concealed_mode ? ST_CONCEALED : ST_OK);
      cmd_flush(CTX, 78, ST_OK);
      cmd_close(CTX, 79, ST_OK);
    end
    drv_wait_done(timeout_cycles, ok);

    // Let the monitor take the last entries
    repeat (2 * drv_poll_cycles) @(posedge clk);
    if (!dump_mode && pics_checked != ffmpeg_frames.size())
      fail($sformatf("%0d pictures output, ffmpeg has %0d", pics_checked, ffmpeg_frames.size()));
    finish_test();
  end

endmodule
