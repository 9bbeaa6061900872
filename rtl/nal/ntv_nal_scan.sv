// Start code scanner
module ntv_nal_scan
  import ntv_pkg::*;
  import ntv_nal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_stream_if.sink stream,
    output logic item_valid,
    input logic item_ready,
    output rbsp_item_t item,
    input logic skip_req,
    input logic [1:0] skip_seq
);

  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned POS_W = 6;
  localparam int unsigned CHUNK = 4;

  // Beat register
  logic beat_valid;
  logic [BEAT_BYTES-1:0][7:0] beat_data;
  logic [POS_W-1:0] beat_bytes;
  logic beat_last;
  logic [POS_W-1:0] pos;

  // Byte state
  logic [1:0] zeros;
  logic [1:0] pend;
  logic in_nal;
  logic skipping;
  logic [1:0] nal_seq;
  logic job_end_due;

  // Output FIFO
  logic fifo_in_valid;
  logic fifo_in_ready;
  rbsp_item_t fifo_in;
  logic [2:0] fifo_count;

  ntv_fifo #(
      .WIDTH($bits(rbsp_item_t)),
      .DEPTH(4)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data(item),
      .count(fifo_count)
  );

  // Start code positions for the fast search
  logic [BEAT_BYTES-1:0] start_at;
  logic fast_found;
  logic [POS_W-1:0] fast_pos;
  logic [1:0] fast_zeros;

  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      logic prev1_zero;
      logic prev2_zero;
      if (k >= 2) begin
        prev1_zero = (beat_data[k-1] == 8'h00);
        prev2_zero = (beat_data[k-2] == 8'h00);
      end else if (k == 1) begin
        prev1_zero = (beat_data[0] == 8'h00);
        prev2_zero = (zeros != 2'd0);
      end else begin
        prev1_zero = (zeros != 2'd0);
        prev2_zero = (zeros == 2'd2);
      end
      start_at[k] = (beat_data[k] == 8'h01) && prev1_zero && prev2_zero &&
          (POS_W'(k) >= pos) && (POS_W'(k) < beat_bytes);
    end

    fast_found = 1'b0;
    fast_pos   = '0;
    for (int k = BEAT_BYTES - 1; k >= 0; k--) begin
      if (start_at[k]) begin
        fast_found = 1'b1;
        fast_pos   = POS_W'(k);
      end
    end

    // Zero run at the end of the beat
    if (beat_bytes >= POS_W'(2)) begin
      if (beat_data[beat_bytes-POS_W'(1)] != 8'h00) begin
        fast_zeros = 2'd0;
      end else if (beat_data[beat_bytes-POS_W'(2)] != 8'h00) begin
        fast_zeros = 2'd1;
      end else begin
        fast_zeros = 2'd2;
      end
    end else if (beat_data[0] != 8'h00) begin
      fast_zeros = 2'd0;
    end else begin
      fast_zeros = (zeros == 2'd0) ? 2'd1 : 2'd2;
    end
  end

  // Chunk of four bytes with emulation prevention removal
  logic [CHUNK-1:0][7:0] chunk;
  logic [2:0] chunk_avail;
  logic [ITEM_BYTES-1:0][7:0] out_bytes;
  logic [2:0] out_count;
  logic [2:0] chunk_used;
  logic chunk_start;
  logic [1:0] chunk_zeros;
  logic [1:0] chunk_pend;

  always_comb begin
    logic stop;
    for (int k = 0; k < CHUNK; k++) begin
      chunk[k] = beat_data[pos+POS_W'(k)];
    end
    chunk_avail = (beat_bytes - pos >= POS_W'(CHUNK)) ? 3'(CHUNK) : 3'(beat_bytes - pos);

    out_bytes = '0;
    out_count = '0;
    chunk_used = '0;
    chunk_start = 1'b0;
    chunk_zeros = zeros;
    chunk_pend = pend;
    stop = 1'b0;
    for (int k = 0; k < CHUNK; k++) begin
      if ((3'(k) < chunk_avail) && !stop) begin
        chunk_used = 3'(k + 1);
        if ((chunk_zeros == 2'd2) && (chunk[k] == 8'h03)) begin
          // Emulation prevention byte: the held zeros are data
          for (int z = 0; z < 2; z++) begin
            if (2'(z) < chunk_pend) begin
              out_bytes[out_count] = 8'h00;
              out_count = out_count + 3'd1;
            end
          end
          chunk_pend  = '0;
          chunk_zeros = '0;
        end else if ((chunk_zeros == 2'd2) && (chunk[k] == 8'h01)) begin
          chunk_start = 1'b1;
          chunk_pend = '0;
          chunk_zeros = '0;
          stop = 1'b1;
        end else if (chunk[k] == 8'h00) begin
          // Zeros past the second one are trailing zeros before a start code
          if (chunk_zeros != 2'd2) begin
            chunk_zeros = chunk_zeros + 2'd1;
          end
          if (chunk_pend != 2'd2) begin
            chunk_pend = chunk_pend + 2'd1;
          end
        end else begin
          for (int z = 0; z < 2; z++) begin
            if (2'(z) < chunk_pend) begin
              out_bytes[out_count] = 8'h00;
              out_count = out_count + 3'd1;
            end
          end
          out_bytes[out_count] = chunk[k];
          out_count = out_count + 3'd1;
          chunk_pend = '0;
          chunk_zeros = '0;
        end
      end
    end
  end

  // Step control
  logic fast_mode;
  logic take_job;
  logic step;
  logic [POS_W-1:0] next_pos;
  logic beat_done;
  logic start_found;

  assign fast_mode = !in_nal || skipping;
  assign take_job = stream.valid && stream.is_job && !beat_valid && !job_end_due && fifo_in_ready;
  assign step = beat_valid && fifo_in_ready;
  assign start_found = fast_mode ? fast_found : chunk_start;
  assign next_pos = fast_mode ? (fast_found ? fast_pos + POS_W'(1) : beat_bytes) : pos + POS_W'(chunk_used);
  assign beat_done = step && (next_pos >= beat_bytes);
  assign stream.ready = rst_n && !job_end_due && fifo_in_ready &&
      (stream.is_job ? !beat_valid : (!beat_valid || beat_done));

  // Item to the parser
  always_comb begin
    fifo_in = '0;
    fifo_in_valid = 1'b0;
    fifo_in.nal_seq = nal_seq;
    if (job_end_due) begin
      fifo_in.kind  = ITEM_JOB_END;
      fifo_in_valid = 1'b1;
    end else if (take_job) begin
      fifo_in.kind  = ITEM_JOB;
      fifo_in.job   = stream.job;
      fifo_in_valid = 1'b1;
    end else if (step && in_nal) begin
      fifo_in.kind = ITEM_DATA;
      fifo_in.nal_end = start_found || (beat_done && beat_last);
      if (!fast_mode) begin
        fifo_in.bytes = out_bytes;
        fifo_in.count = out_count;
      end
      fifo_in_valid = (out_count != '0 && !fast_mode) || fifo_in.nal_end;
    end
  end

  // Beat and byte state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_bytes <= '0;
      beat_last <= 1'b0;
      pos <= '0;
      zeros <= '0;
      pend <= '0;
      in_nal <= 1'b0;
      skipping <= 1'b0;
      nal_seq <= '0;
      job_end_due <= 1'b0;
    end else begin
      if (job_end_due && fifo_in_ready) begin
        job_end_due <= 1'b0;
      end

      // Start a job
      if (take_job) begin
        zeros <= '0;
        pend <= '0;
        in_nal <= 1'b0;
        skipping <= 1'b0;
        job_end_due <= !((stream.job.kind == JOB_DECODE) && (stream.job.length != '0));
      end

      // Consume bytes
      if (step) begin
        pos <= next_pos;
        if (fast_mode) begin
          zeros <= fast_found ? 2'd0 : fast_zeros;
          pend  <= '0;
        end else begin
          zeros <= chunk_zeros;
          pend  <= chunk_pend;
        end
        if (fifo_in_valid && fifo_in.nal_end) begin
          nal_seq  <= nal_seq + 2'd1;
          skipping <= 1'b0;
        end
        if (beat_done && beat_last) begin
          in_nal <= 1'b0;
          job_end_due <= 1'b1;
        end else if (start_found) begin
          in_nal   <= 1'b1;
          skipping <= 1'b0;
        end
        if (beat_done) begin
          beat_valid <= 1'b0;
        end
      end

      // Skip the rest of the NAL the parser has finished
      if (skip_req && in_nal && (skip_seq == nal_seq) && !(step && fifo_in_valid && fifo_in.nal_end)) begin
        skipping <= 1'b1;
      end

      // Load a data beat
      if (stream.valid && stream.ready && !stream.is_job) begin
        beat_valid <= 1'b1;
        beat_bytes <= stream.bytes;
        beat_last <= stream.last;
        pos <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream.valid && stream.ready && !stream.is_job) begin
      beat_data <= stream.data;
    end
  end

  // Unused FIFO level
  logic unused;
  assign unused = ^fifo_count;

endmodule
