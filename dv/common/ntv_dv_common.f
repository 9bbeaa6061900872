+incdir+dv/common
dv/common/ntv_axil_master_bfm.sv
dv/common/ntv_axi_mem_bfm.sv
