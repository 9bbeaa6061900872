rtl/host/ntv_host.sv
