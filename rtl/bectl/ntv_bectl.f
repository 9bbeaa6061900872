rtl/bectl/ntv_bectl_fetch.sv
rtl/bectl/ntv_bectl_picq.sv
rtl/bectl/ntv_bectl.sv
