rtl/refc/ntv_refc.sv
