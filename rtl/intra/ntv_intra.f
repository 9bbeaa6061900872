rtl/intra/ntv_intra.sv
