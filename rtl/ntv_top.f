-f rtl/ntv_pkg.f
-f rtl/ntv_if.f
-f rtl/ntv_lib.f
-f rtl/host/ntv_host.f
-f rtl/mem/ntv_mem.f
-f rtl/nal/ntv_nal.f
-f rtl/cabac/ntv_cabac.f
-f rtl/mbsyn/ntv_mbsyn.f
-f rtl/dpb/ntv_dpb.f
-f rtl/bectl/ntv_bectl.f
-f rtl/mvp/ntv_mvp.f
-f rtl/refc/ntv_refc.f
-f rtl/inter/ntv_inter.f
-f rtl/itq/ntv_itq.f
-f rtl/intra/ntv_intra.f
-f rtl/dbf/ntv_dbf.f
rtl/top/ntv_top.sv
