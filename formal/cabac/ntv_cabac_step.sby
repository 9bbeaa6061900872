[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ntv_pkg.sv ntv_cabac_pkg.sv ntv_cabac_step.sv ntv_cabac_bypass.sv ntv_cabac_bin_ref.sv ntv_cabac_step_formal.sv --top ntv_cabac_step_formal
prep -top ntv_cabac_step_formal

[files]
rtl/pkg/ntv_pkg.sv
rtl/cabac/ntv_cabac_pkg.sv
rtl/cabac/ntv_cabac_step.sv
rtl/cabac/ntv_cabac_bypass.sv
formal/cabac/ntv_cabac_bin_ref.sv
formal/cabac/ntv_cabac_step_formal.sv
