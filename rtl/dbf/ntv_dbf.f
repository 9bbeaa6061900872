rtl/dbf/ntv_dbf.sv
