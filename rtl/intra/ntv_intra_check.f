rtl/intra/ntv_intra_check.sv
