rtl/mem/ntv_mem_check.sv
