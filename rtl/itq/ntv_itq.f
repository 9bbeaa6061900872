rtl/itq/ntv_itq_pkg.sv
rtl/itq/ntv_itq_dc.sv
rtl/itq/ntv_itq_core4.sv
rtl/itq/ntv_itq_core8.sv
rtl/itq/ntv_itq.sv
