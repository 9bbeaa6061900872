rtl/inter/ntv_inter_pkg.sv
rtl/inter/ntv_inter_luma.sv
rtl/inter/ntv_inter_chroma.sv
rtl/inter/ntv_inter_weight.sv
rtl/inter/ntv_inter_wprep.sv
rtl/inter/ntv_inter.sv
