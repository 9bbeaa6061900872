rtl/lib/ntv_ram_sp.sv
rtl/lib/ntv_ram_1r1w.sv
rtl/lib/ntv_fifo.sv
