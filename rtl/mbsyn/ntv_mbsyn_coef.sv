// Coefficient collection and record packing
module ntv_mbsyn_coef
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Macroblock framing
    input logic clear,
    input logic [STAGE_WORD_W-1:0] word_base,
    input logic field,
    input logic flush,
    output logic idle,
    output logic [8:0] coef_count,
    output logic [STAGE_WORD_W-1:0] word_end,

    // Levels of the block being decoded
    input logic [15:0] coef_we,
    input logic [15:0][5:0] coef_scan,
    input logic signed [15:0][15:0] coef_level,

    // Hand the finished block to the packer
    input logic handoff,
    input logic [5:0] handoff_block,
    input scan_e handoff_scan,
    output logic handoff_ready,

    // Record words
    output logic word_we,
    output logic [STAGE_WORD_W-1:0] word_index,
    output beat_t word_data
);

  // Collected block
  logic signed [15:0] collect_level[64];
  logic [63:0] collect_mask;

  // Block being packed
  logic signed [15:0] drain_level[64];
  logic [63:0] drain_mask;
  logic [5:0] drain_block;
  scan_e drain_scan;

  // Partial word
  coef_pair_t [COEF_PAIRS_PER_WORD-1:0] pairs;
  logic [2:0] pair_slot;
  logic [STAGE_WORD_W-1:0] word_count;

  assign handoff_ready = (drain_mask == '0);
  assign idle = (drain_mask == '0) && (collect_mask == '0);
  assign word_end = word_base + word_count + STAGE_WORD_W'(pair_slot != 3'd0);

  // Collect levels at their scan index
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 16; lane++) begin
      if (coef_we[lane]) begin
        collect_level[coef_scan[lane]] <= coef_level[lane];
      end
    end
    if (handoff && handoff_ready) begin
      drain_level <= collect_level;
    end
  end

  // Scan positions written this cycle
  logic [63:0] written;

  always_comb begin
    written = '0;
    for (int lane = 0; lane < 16; lane++) begin
      if (coef_we[lane]) begin
        written[coef_scan[lane]] = 1'b1;
      end
    end
  end

  // Pick the lowest remaining scan index
  logic [5:0] next_index;
  logic [5:0] next_position;
  coef_pair_t next_pair;
  coef_pair_t [COEF_PAIRS_PER_WORD-1:0] pairs_next;

  always_comb begin
    next_index = '0;
    for (int index = 63; index >= 0; index--) begin
      if (drain_mask[index]) begin
        next_index = 6'(index);
      end
    end
    case (drain_scan)
      SCAN_8X8: next_position = scan8_position(next_index, field);
      SCAN_CHROMA_DC: next_position = next_index;
      default: next_position = scan4_position(next_index[3:0], field);
    endcase
    next_pair = '0;
    next_pair.level = drain_level[next_index];
    next_pair.block = drain_block;
    next_pair.position = next_position;
    pairs_next = pairs;
    pairs_next[pair_slot] = next_pair;
  end

  // Pack pairs eight to a word
  always_comb begin
    word_we = 1'b0;
    word_index = word_base + word_count;
    word_data = pairs_next;
    if (drain_mask != '0) begin
      word_we = (pair_slot == 3'd7);
    end else if (flush && (pair_slot != 3'd0)) begin
      word_we   = 1'b1;
      word_data = pairs;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collect_mask <= '0;
      drain_mask <= '0;
      drain_block <= '0;
      drain_scan <= SCAN_4X4;
      pairs <= '0;
      pair_slot <= '0;
      word_count <= '0;
      coef_count <= '0;
    end else if (clear) begin
      collect_mask <= '0;
      drain_mask <= '0;
      pairs <= '0;
      pair_slot <= '0;
      word_count <= '0;
      coef_count <= '0;
    end else begin
      if (handoff && handoff_ready) begin
        drain_mask   <= collect_mask;
        drain_block  <= handoff_block;
        drain_scan   <= handoff_scan;
        collect_mask <= written;
      end else begin
        collect_mask <= collect_mask | written;
      end

      if (drain_mask != '0) begin
        drain_mask <= drain_mask & ~(64'd1 << next_index);
        coef_count <= coef_count + 9'd1;
        pair_slot  <= pair_slot + 3'd1;
        if (pair_slot == 3'd7) begin
          pairs <= '0;
          word_count <= word_count + STAGE_WORD_W'(1);
        end else begin
          pairs <= pairs_next;
        end
      end else if (flush && (pair_slot != 3'd0)) begin
        pairs <= '0;
        pair_slot <= '0;
        word_count <= word_count + STAGE_WORD_W'(1);
      end
    end
  end

endmodule
