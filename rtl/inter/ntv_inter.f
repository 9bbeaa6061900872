rtl/inter/ntv_inter.sv
