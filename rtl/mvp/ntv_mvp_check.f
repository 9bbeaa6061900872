rtl/mvp/ntv_mvp_check.sv
