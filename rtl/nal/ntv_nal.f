rtl/nal/ntv_nal.sv
