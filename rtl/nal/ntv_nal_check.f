rtl/nal/ntv_nal_check.sv
