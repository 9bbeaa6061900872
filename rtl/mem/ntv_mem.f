rtl/mem/ntv_mem.sv
