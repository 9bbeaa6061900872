rtl/host/ntv_host_regs.sv
rtl/host/ntv_host_fetch.sv
rtl/host/ntv_host_disp.sv
rtl/host/ntv_host_stream.sv
rtl/host/ntv_host_retire.sv
rtl/host/ntv_host_cpl.sv
rtl/host/ntv_host.sv
