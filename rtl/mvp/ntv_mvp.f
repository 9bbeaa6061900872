rtl/mvp/ntv_mvp_pkg.sv
rtl/mvp/ntv_mvp_pred.sv
rtl/mvp/ntv_mvp_records.sv
rtl/mvp/ntv_mvp.sv
