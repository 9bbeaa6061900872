rtl/bectl/ntv_bectl.sv
