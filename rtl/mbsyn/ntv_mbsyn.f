rtl/mbsyn/ntv_mbsyn_pkg.sv
rtl/mbsyn/ntv_mbsyn_bins_pkg.sv
rtl/mbsyn/ntv_mbsyn_vlc_rom.sv
rtl/mbsyn/ntv_mbsyn_bitrd.sv
rtl/mbsyn/ntv_mbsyn_resid.sv
rtl/mbsyn/ntv_mbsyn_coef.sv
rtl/mbsyn/ntv_mbsyn_rsdctl.sv
rtl/mbsyn/ntv_mbsyn_edges.sv
rtl/mbsyn/ntv_mbsyn_nbr.sv
rtl/mbsyn/ntv_mbsyn_mbinfo.sv
rtl/mbsyn/ntv_mbsyn_field.sv
rtl/mbsyn/ntv_mbsyn_cabac.sv
rtl/mbsyn/ntv_mbsyn_follow.sv
rtl/mbsyn/ntv_mbsyn_mvdctx.sv
rtl/mbsyn/ntv_mbsyn_mbfields.sv
rtl/mbsyn/ntv_mbsyn_mbfsm.sv
rtl/mbsyn/ntv_mbsyn_mbctl.sv
rtl/mbsyn/ntv_mbsyn_stagectl.sv
rtl/mbsyn/ntv_mbsyn_stage.sv
rtl/mbsyn/ntv_mbsyn_ringwr.sv
rtl/mbsyn/ntv_mbsyn.sv
