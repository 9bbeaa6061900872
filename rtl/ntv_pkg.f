rtl/pkg/ntv_pkg.sv
