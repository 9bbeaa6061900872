rtl/refc/ntv_refc_queue_check.sv
rtl/refc/ntv_refc_tags_check.sv
rtl/refc/ntv_refc_serve_check.sv
rtl/refc/ntv_refc_check.sv
