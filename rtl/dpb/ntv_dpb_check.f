rtl/dpb/ntv_dpb_check.sv
