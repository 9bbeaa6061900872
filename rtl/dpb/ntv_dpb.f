rtl/dpb/ntv_dpb_pkg.sv
rtl/dpb/ntv_dpb_scan.sv
rtl/dpb/ntv_dpb_poc.sv
rtl/dpb/ntv_dpb_list.sv
rtl/dpb/ntv_dpb_mark.sv
rtl/dpb/ntv_dpb_rec.sv
rtl/dpb/ntv_dpb_out.sv
rtl/dpb/ntv_dpb_table.sv
rtl/dpb/ntv_dpb_jobs.sv
rtl/dpb/ntv_dpb_desc.sv
rtl/dpb/ntv_dpb.sv
