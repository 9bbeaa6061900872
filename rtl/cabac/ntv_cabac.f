rtl/cabac/ntv_cabac.sv
