rtl/dbf/ntv_dbf_check.sv
