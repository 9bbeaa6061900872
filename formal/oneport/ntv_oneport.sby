[tasks]
itq
intra
mvp
mbsyn
mbsyn_stage
dbf
dbf_recon
nal

[options]
mode prove

[engines]
abc pdr

[script]
itq: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_itq_pkg.sv ntv_itq_dc.sv ntv_itq_core4.sv ntv_itq_core8.sv ntv_itq.sv  ntv_itq_oneport.sv --top ntv_itq --allow-toplevel-iface-ports -D SYNTHESIS
intra: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_intra_pkg.sv ntv_intra_rows.sv ntv_intra_nbr.sv ntv_intra.sv  ntv_intra_oneport.sv --top ntv_intra --allow-toplevel-iface-ports -D SYNTHESIS
mvp: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_mvp_pkg.sv ntv_mvp_pred.sv ntv_mvp_nbr.sv ntv_mvp_records.sv ntv_mvp_part.sv ntv_mvp_scale.sv ntv_mvp_direct.sv ntv_mvp_col.sv ntv_mvp_store.sv ntv_mvp.sv  ntv_mvp_oneport.sv --top ntv_mvp --allow-toplevel-iface-ports -D SYNTHESIS
mbsyn: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_mbsyn_pkg.sv ntv_mbsyn_bins_pkg.sv ntv_mbsyn_vlc_rom.sv ntv_mbsyn_bitrd.sv ntv_mbsyn_resid.sv ntv_mbsyn_coef.sv ntv_mbsyn_rsdctl.sv ntv_mbsyn_edges.sv ntv_mbsyn_nbr.sv ntv_mbsyn_mbinfo.sv ntv_mbsyn_field.sv ntv_mbsyn_cabac.sv ntv_mbsyn_follow.sv ntv_mbsyn_mvdctx.sv ntv_mbsyn_mbfields.sv ntv_mbsyn_mbfsm.sv ntv_mbsyn_mbctl.sv ntv_mbsyn_stagectl.sv ntv_mbsyn_stage.sv ntv_mbsyn_ringwr.sv ntv_mbsyn.sv  ntv_mbsyn_oneport.sv --top ntv_mbsyn --allow-toplevel-iface-ports -D SYNTHESIS
mbsyn_stage: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_mbsyn_pkg.sv ntv_mbsyn_stage.sv ntv_mbsyn_stage_oneport.sv --top ntv_mbsyn_stage -D SYNTHESIS
dbf: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_itq_pkg.sv ntv_dbf_pkg.sv ntv_dbf_filter.sv ntv_dbf_bs.sv ntv_dbf_burst.sv ntv_dbf_gather.sv ntv_dbf_motion.sv ntv_dbf_window.sv ntv_dbf_edges.sv ntv_dbf_write.sv ntv_dbf.sv  ntv_dbf_oneport.sv --top ntv_dbf --allow-toplevel-iface-ports -D SYNTHESIS
dbf_recon: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_memstat_if.sv ntv_stream_if.sv ntv_bits_if.sv ntv_fe_evt_if.sv ntv_recw_if.sv ntv_slice_res_if.sv ntv_cabac_if.sv ntv_picq_if.sv ntv_ring_if.sv ntv_cmpl_if.sv ntv_ctxrst_if.sv ntv_picdone_if.sv ntv_sync_if.sv ntv_recbc_if.sv ntv_motion_if.sv ntv_refwin_if.sv ntv_mbbuf_if.sv ntv_fifo.sv ntv_ram_free.sv ntv_itq_pkg.sv ntv_dbf_pkg.sv ntv_dbf_filter.sv ntv_dbf_bs.sv ntv_dbf_burst.sv ntv_dbf_gather.sv ntv_dbf_motion.sv ntv_dbf_window.sv ntv_dbf_edges.sv ntv_dbf_write.sv ntv_dbf.sv  ntv_dbf_oneport.sv --top ntv_dbf --allow-toplevel-iface-ports -D SYNTHESIS -D NTV_ONEPORT_RECON
nal: read_slang ntv_pkg.sv ntv_mem_rd_if.sv ntv_mem_wr_if.sv ntv_ctxtab_if.sv ntv_ram_free.sv ntv_nal_pkg.sv ntv_nal_store_wr.sv ntv_nal_store.sv ntv_nal_oneport.sv --top ntv_nal_store --allow-toplevel-iface-ports -D SYNTHESIS
itq: hierarchy -check -top ntv_itq
intra: hierarchy -check -top ntv_intra
mvp: hierarchy -check -top ntv_mvp
mbsyn: hierarchy -check -top ntv_mbsyn
mbsyn_stage: hierarchy -check -top ntv_mbsyn_stage
dbf: hierarchy -check -top ntv_dbf
dbf_recon: hierarchy -check -top ntv_dbf
nal: hierarchy -check -top ntv_nal_store
proc
flatten
delete -output
opt_expr -keepdc
opt_clean
opt -noff -keepdc
memory_dff
memory_collect
opt -full
memory_map -formal
techmap
opt -fast
setundef -undriven -anyseq
opt_clean

[files]
rtl/pkg/ntv_pkg.sv
rtl/if/ntv_mem_rd_if.sv
rtl/if/ntv_mem_wr_if.sv
rtl/if/ntv_ctxtab_if.sv
rtl/if/ntv_memstat_if.sv
rtl/if/ntv_stream_if.sv
rtl/if/ntv_bits_if.sv
rtl/if/ntv_fe_evt_if.sv
rtl/if/ntv_recw_if.sv
rtl/if/ntv_slice_res_if.sv
rtl/if/ntv_cabac_if.sv
rtl/if/ntv_picq_if.sv
rtl/if/ntv_ring_if.sv
rtl/if/ntv_cmpl_if.sv
rtl/if/ntv_ctxrst_if.sv
rtl/if/ntv_picdone_if.sv
rtl/if/ntv_sync_if.sv
rtl/if/ntv_recbc_if.sv
rtl/if/ntv_motion_if.sv
rtl/if/ntv_refwin_if.sv
rtl/if/ntv_mbbuf_if.sv
rtl/lib/ntv_fifo.sv
formal/oneport/ntv_ram_free.sv
rtl/itq/ntv_itq_pkg.sv
rtl/itq/ntv_itq_dc.sv
rtl/itq/ntv_itq_core4.sv
rtl/itq/ntv_itq_core8.sv
rtl/itq/ntv_itq.sv
formal/oneport/ntv_itq_oneport.sv
rtl/intra/ntv_intra_pkg.sv
rtl/intra/ntv_intra_rows.sv
rtl/intra/ntv_intra_nbr.sv
rtl/intra/ntv_intra.sv
formal/oneport/ntv_intra_oneport.sv
rtl/mvp/ntv_mvp_pkg.sv
rtl/mvp/ntv_mvp_pred.sv
rtl/mvp/ntv_mvp_nbr.sv
rtl/mvp/ntv_mvp_records.sv
rtl/mvp/ntv_mvp_part.sv
rtl/mvp/ntv_mvp_scale.sv
rtl/mvp/ntv_mvp_direct.sv
rtl/mvp/ntv_mvp_col.sv
rtl/mvp/ntv_mvp_store.sv
rtl/mvp/ntv_mvp.sv
formal/oneport/ntv_mvp_oneport.sv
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
formal/oneport/ntv_mbsyn_oneport.sv
formal/oneport/ntv_mbsyn_stage_oneport.sv
rtl/dbf/ntv_dbf_pkg.sv
rtl/dbf/ntv_dbf_filter.sv
rtl/dbf/ntv_dbf_bs.sv
rtl/dbf/ntv_dbf_burst.sv
rtl/dbf/ntv_dbf_gather.sv
rtl/dbf/ntv_dbf_motion.sv
rtl/dbf/ntv_dbf_window.sv
rtl/dbf/ntv_dbf_edges.sv
rtl/dbf/ntv_dbf_write.sv
rtl/dbf/ntv_dbf.sv
formal/oneport/ntv_dbf_oneport.sv
rtl/nal/ntv_nal_pkg.sv
rtl/nal/ntv_nal_store_wr.sv
rtl/nal/ntv_nal_store.sv
formal/oneport/ntv_nal_oneport.sv
