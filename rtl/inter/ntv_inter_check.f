rtl/inter/ntv_inter_check.sv
