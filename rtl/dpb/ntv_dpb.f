rtl/dpb/ntv_dpb.sv
