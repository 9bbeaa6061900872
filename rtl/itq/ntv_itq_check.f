rtl/itq/ntv_itq_check.sv
