// Syntax ring pointers, byte offsets within each context's ring
interface ntv_ring_if;
  import ntv_pkg::*;

  // Write pointer moves on write responses only
  logic [NUM_CTX-1:0][31:0] wr_ptr;
  logic [NUM_CTX-1:0][31:0] rd_ptr;

  modport fe(output wr_ptr, input rd_ptr);
  modport be(input wr_ptr, output rd_ptr);
endinterface
