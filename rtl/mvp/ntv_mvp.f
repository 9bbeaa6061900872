rtl/mvp/ntv_mvp.sv
