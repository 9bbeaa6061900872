rtl/bectl/ntv_bectl_check.sv
rtl/bectl/ntv_bectl_picq_check.sv
