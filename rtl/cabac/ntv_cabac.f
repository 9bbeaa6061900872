rtl/cabac/ntv_cabac_pkg.sv
rtl/cabac/ntv_cabac_init_rom.sv
rtl/cabac/ntv_cabac_step.sv
rtl/cabac/ntv_cabac_bypass.sv
rtl/cabac/ntv_cabac_suffix.sv
rtl/cabac/ntv_cabac_store.sv
rtl/cabac/ntv_cabac_prep.sv
rtl/cabac/ntv_cabac_bitbuf.sv
rtl/cabac/ntv_cabac_request.sv
rtl/cabac/ntv_cabac_core.sv
rtl/cabac/ntv_cabac.sv
