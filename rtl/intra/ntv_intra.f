rtl/intra/ntv_intra_pkg.sv
rtl/intra/ntv_intra_rows.sv
rtl/intra/ntv_intra_nbr.sv
rtl/intra/ntv_intra.sv
