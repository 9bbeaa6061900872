rtl/lib/ntv_fifo_check.sv
-f rtl/host/ntv_host_check.f
-f rtl/mem/ntv_mem_check.f
-f rtl/nal/ntv_nal_check.f
-f rtl/cabac/ntv_cabac_check.f
-f rtl/mbsyn/ntv_mbsyn_check.f
-f rtl/dpb/ntv_dpb_check.f
-f rtl/bectl/ntv_bectl_check.f
rtl/bectl/ntv_be_fence_check.sv
-f rtl/mvp/ntv_mvp_check.f
-f rtl/refc/ntv_refc_check.f
-f rtl/inter/ntv_inter_check.f
-f rtl/itq/ntv_itq_check.f
-f rtl/intra/ntv_intra_check.f
-f rtl/dbf/ntv_dbf_check.f
rtl/top/ntv_top_check.sv
