rtl/mbsyn/ntv_mbsyn.sv
