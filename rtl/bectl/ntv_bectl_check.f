rtl/bectl/ntv_bectl_check.sv
