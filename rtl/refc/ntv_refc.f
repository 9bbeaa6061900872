rtl/refc/ntv_refc_pkg.sv
rtl/refc/ntv_refc_tags.sv
rtl/refc/ntv_refc_serve.sv
rtl/refc/ntv_refc_queue.sv
rtl/refc/ntv_refc.sv
