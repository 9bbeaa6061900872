rtl/itq/ntv_itq.sv
