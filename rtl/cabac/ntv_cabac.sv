// CABAC engine
module ntv_cabac
  import ntv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ntv_cabac_if.engine cabac
);

  // Placeholder outputs
  assign cabac.init_ready = '0;
  assign cabac.req_ready = '0;
  assign cabac.rsp_valid = '0;
  assign cabac.rsp_bins = '0;
  assign cabac.rsp_count = '0;
  assign cabac.rsp_value = '0;
  assign cabac.coef_valid = '0;
  assign cabac.coef_index = '0;
  assign cabac.coef_level = '0;
  assign cabac.coef_last = '0;
  assign cabac.err = '0;
  assign cabac.consume = '0;

endmodule
