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
