rtl/host/ntv_host_check.sv
