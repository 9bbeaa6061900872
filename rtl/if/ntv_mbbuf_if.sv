// Write port into the next stage's macroblock buffer
interface ntv_mbbuf_if #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ADDR_W = 5
);
  // Rows 0 to 15 luma, 16 to 23 chroma (Cb in the low half, Cr in the high half).
  // The bank toggles on every pulse of sync, on both sides.
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic wr_bank;

  modport producer(output wr_en, output wr_addr, output wr_data, output wr_bank);
  modport consumer(input wr_en, input wr_addr, input wr_data, input wr_bank);
endinterface
