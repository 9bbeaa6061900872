rtl/mbsyn/ntv_mbsyn_bitrd_check.sv
rtl/mbsyn/ntv_mbsyn_stage_check.sv
rtl/mbsyn/ntv_mbsyn_ringwr_check.sv
rtl/mbsyn/ntv_mbsyn_check.sv
rtl/mbsyn/ntv_mbsyn_mbfsm_check.sv
rtl/mbsyn/ntv_mbsyn_edges_check.sv
rtl/mbsyn/ntv_mbsyn_cabac_check.sv
