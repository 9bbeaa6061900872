rtl/mem/ntv_mem_rd.sv
rtl/mem/ntv_mem_wr.sv
rtl/mem/ntv_mem_stat.sv
rtl/mem/ntv_mem.sv
