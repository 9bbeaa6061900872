rtl/cabac/ntv_cabac_check.sv
