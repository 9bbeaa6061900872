// Residual block sequencing of one macroblock
module ntv_mbsyn_rsdctl
  import ntv_pkg::*;
  import ntv_mbsyn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cancel,

    // Bit window
    input logic [WIN_BITS-1:0] window,
    input logic [WIN_COUNT_W-1:0] avail,
    input logic ended,
    output logic [USE_W-1:0] consume,

    // Macroblock control
    input logic clear,
    input logic pcm_fill,
    input logic start,
    output logic done,
    output logic error,
    input logic flush,
    output logic idle,
    input logic inter,
    input logic intra16,
    input logic mono,
    input logic [5:0] cbp,
    input logic transform_8x8,
    input logic field_pic,

    // CABAC residual blocks through the element sequencer
    input logic cabac,
    output logic block_req,
    input logic block_done,
    input logic [6:0] block_total,
    input logic cabac_coef_we,
    input logic [5:0] cabac_coef_scan,
    input logic signed [15:0] cabac_coef_level,
    output logic [2:0] dc_cbf,

    // Next coded block, asked for in the cycle in which the current one ends empty
    output logic [4:0] ahead_step,
    output logic ahead_valid,
    input logic ahead_taken,
    output logic coef_hold,

    // First coded block, asked for together with mb_qp_delta
    output logic [4:0] first_step,
    output logic first_valid,
    input logic first_taken,

    // Block at each sequence step, from the neighbor context
    output logic [4:0] seq_step,
    input logic seq_present,
    input logic [3:0] seq_block,
    input logic seq_chroma,
    input logic seq_cr,
    input logic [1:0] seq_chroma_index,
    input resid_req_t resid_req,
    input logic [5:0] handoff_block,
    input scan_e handoff_scan,

    // Coefficient counts for nC and the record
    output logic [15:0][4:0] total_luma,  // raster order
    output logic [3:0][4:0] total_cb,
    output logic [3:0][4:0] total_cr,
    output logic [15:0] nonzero,  // luma4x4BlkIdx order
    output logic [8:0] coef_count,
    output logic [STAGE_WORD_W-1:0] coef_word_end,

    // Coefficient record words
    output logic word_we,
    output logic [STAGE_WORD_W-1:0] word_index,
    output beat_t word_data
);

  typedef enum logic [1:0] {
    Q_IDLE,
    Q_NEXT,
    Q_WAIT,
    Q_FINISH
  } q_state_e;

  q_state_e state;

  // A finished block waits here until the packer takes it
  logic pend;
  logic [5:0] pend_block;
  scan_e pend_scan;
  logic can_start;
  logic complete;

  // Block decoder and coefficient packer
  logic resid_done;
  logic [4:0] resid_total;
  logic [15:0] coef_we;
  logic [15:0][5:0] coef_scan;
  logic signed [15:0][15:0] coef_level;
  logic vlc_done;
  logic [4:0] vlc_total;
  logic [15:0] vlc_we;
  logic [15:0][5:0] vlc_scan;
  logic signed [15:0][15:0] vlc_level;
  logic present;

  // A CABAC 8x8 block is one request at its first part
  assign present   = seq_present && !(cabac && resid_req.eight && (seq_block[1:0] != 2'd0));
  assign block_req = cabac && (state == Q_NEXT) && present && can_start;

  // Block results from the CAVLC decoder or the CABAC engine
  always_comb begin
    resid_done  = cabac ? block_done : vlc_done;
    resid_total = cabac ? ((block_total > 7'd16) ? 5'd16 : 5'(block_total)) : vlc_total;
    coef_we     = vlc_we;
    coef_scan   = vlc_scan;
    coef_level  = vlc_level;
    if (cabac) begin
      coef_we = '0;
      coef_we[0] = cabac_coef_we;
      coef_scan[0] = cabac_coef_scan;
      coef_level[0] = cabac_coef_level;
    end
  end
  logic handoff_ready;
  logic [STAGE_WORD_W-1:0] coef_base;

  assign coef_base = inter ? STAGE_WORD_W'(1 + MB_MVD_WORDS) : STAGE_WORD_W'(1);

  ntv_mbsyn_resid u_resid (
      .clk(clk),
      .rst_n(rst_n),
      .start((state == Q_NEXT) && present && can_start && !cabac),
      .req(resid_req),
      .cancel(cancel),
      .window(window),
      .avail(avail),
      .ended(ended),
      .consume(consume),
      .done(vlc_done),
      .error(error),
      .total_coeff(vlc_total),
      .coef_we(vlc_we),
      .coef_scan(vlc_scan),
      .coef_level(vlc_level)
  );

  ntv_mbsyn_coef u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .word_base(coef_base),
      .field(field_pic),
      .flush(flush),
      .idle(idle),
      .coef_count(coef_count),
      .word_end(coef_word_end),
      .coef_we(coef_we),
      .coef_scan(coef_scan),
      .coef_level(coef_level),
      .handoff(pend && handoff_ready),
      .handoff_block(pend_block),
      .handoff_scan(pend_scan),
      .handoff_ready(handoff_ready),
      .word_we(word_we),
      .word_index(word_index),
      .word_data(word_data)
  );

  // Steps that carry a block, so that absent blocks cost no cycles
  logic [SEQ_LAST:0] coded;
  logic [SEQ_LAST:0] ahead;
  logic [4:0] next_step;
  logic next_found;
  logic first_found;

  always_comb begin
    coded = '0;
    coded[SEQ_LUMA_DC] = intra16;
    for (int block = 0; block < 16; block++) begin
      coded[1+block] = cbp[block/4] && !(cabac && transform_8x8 && ((block % 4) != 0));
    end
    coded[SEQ_CB_DC] = !mono && (cbp[5:4] != 2'd0);
    coded[SEQ_CR_DC] = coded[SEQ_CB_DC];
    for (int block = 0; block < 8; block++) begin
      coded[int'(SEQ_CR_DC)+1+block] = !mono && cbp[5];
    end
    ahead = coded & ~(((SEQ_LAST + 1)'(1) << (seq_step + 5'd1)) - 1'b1);
    next_step = seq_step;
    next_found = 1'b0;
    first_step = SEQ_LUMA_DC;
    first_found = 1'b0;
    for (int step = int'(SEQ_LAST); step >= 0; step--) begin
      if (ahead[step]) begin
        next_step  = 5'(step);
        next_found = 1'b1;
      end
      if (coded[step]) begin
        first_step  = 5'(step);
        first_found = 1'b1;
      end
    end
  end

  assign first_valid = cabac && first_found;

  // Start a block once the previous one leaves the collect buffer; an empty 4x4 block needs no handoff
  assign can_start = !pend || handoff_ready;

  // Hold the coefficients of a block that was asked for ahead until the previous block is handed
  // over, because both would land in the one collect buffer
  assign coef_hold = pend && !handoff_ready;
  assign ahead_step = next_step;
  assign ahead_valid = cabac && (state == Q_WAIT) && next_found;
  assign complete = !resid_req.eight || (seq_block[1:0] == 2'd3) || cabac;
  assign done = (((state == Q_NEXT) && !present && !next_found) || (state == Q_FINISH)) && can_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Q_IDLE;
      seq_step <= '0;
      pend <= 1'b0;
      pend_block <= '0;
      pend_scan <= SCAN_4X4;
      total_luma <= '0;
      total_cb <= '0;
      total_cr <= '0;
      nonzero <= '0;
      dc_cbf <= '0;
    end else if (cancel || error) begin
      state <= Q_IDLE;
      pend  <= 1'b0;
    end else begin
      if (pend && handoff_ready) begin
        pend <= 1'b0;
      end
      if (clear) begin
        total_luma <= '0;
        total_cb <= '0;
        total_cr <= '0;
        nonzero <= '0;
        dc_cbf <= '0;
      end else if (pcm_fill) begin
        total_luma <= {16{5'd16}};
        total_cb   <= {4{5'd16}};
        total_cr   <= {4{5'd16}};
        dc_cbf     <= 3'b111;
      end
      case (state)
        Q_IDLE: begin
          if (start) begin
            seq_step <= first_taken ? first_step : SEQ_LUMA_DC;
            state <= first_taken ? Q_WAIT : Q_NEXT;
          end
        end

        // Start each coded block, jump over the others
        Q_NEXT: begin
          if (present) begin
            if (can_start) begin
              state <= Q_WAIT;
            end
          end else if (!next_found) begin
            if (can_start) begin
              state <= Q_IDLE;
            end
          end else begin
            seq_step <= next_step;
          end
        end

        // Keep the block's coefficient count for nC and the nonzero mask
        Q_WAIT: begin
          if (resid_done) begin
            if ((seq_step != SEQ_LUMA_DC) && (seq_step <= 5'd16)) begin
              total_luma[blk_to_raster(seq_block)] <= resid_total;
              if (cabac && transform_8x8) begin
                total_luma[blk_to_raster(seq_block)+4'd1] <= resid_total;
                total_luma[blk_to_raster(seq_block)+4'd4] <= resid_total;
                total_luma[blk_to_raster(seq_block)+4'd5] <= resid_total;
              end
              if (transform_8x8) begin
                if (resid_total != '0) begin
                  nonzero[{seq_block[3:2], 2'b00}+:4] <= 4'hF;
                end
              end else begin
                nonzero[seq_block] <= (resid_total != '0);
              end
            end else if (seq_step == SEQ_LUMA_DC) begin
              dc_cbf[0] <= (resid_total != '0);
            end else if (seq_step == SEQ_CB_DC) begin
              dc_cbf[1] <= (resid_total != '0);
            end else if (seq_step == SEQ_CR_DC) begin
              dc_cbf[2] <= (resid_total != '0);
            end else if (seq_chroma) begin
              if (seq_cr) begin
                total_cr[seq_chroma_index] <= resid_total;
              end else begin
                total_cb[seq_chroma_index] <= resid_total;
              end
            end

            // Hand the block to the packer, all four parts of an 8x8 block at once
            if (complete && (resid_req.eight || (resid_total != '0))) begin
              pend <= 1'b1;
              pend_block <= handoff_block;
              pend_scan <= handoff_scan;
            end
            seq_step <= next_found ? next_step : seq_step;
            if (ahead_taken) begin
              state <= Q_WAIT;
            end else begin
              state <= next_found ? Q_NEXT : Q_FINISH;
            end
          end
        end

        default: begin
          if (can_start) begin
            state <= Q_IDLE;
          end
        end
      endcase
    end
  end

endmodule
