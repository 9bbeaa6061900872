rtl/nal/ntv_nal_check.sv
rtl/nal/ntv_nal_store_check.sv
