rtl/inter/ntv_inter_luma.sv
rtl/inter/ntv_inter_chroma.sv
rtl/inter/ntv_inter.sv
