rtl/bectl/ntv_bectl_fetch.sv
rtl/bectl/ntv_bectl.sv
