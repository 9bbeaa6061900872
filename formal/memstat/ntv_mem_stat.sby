[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang ntv_pkg.sv ntv_mem_stat.sv ntv_mem_stat_formal.sv --top ntv_mem_stat_formal -G ASSUME_RULES=0
cover: read_slang ntv_pkg.sv ntv_mem_stat.sv ntv_mem_stat_formal.sv --top ntv_mem_stat_formal -G ASSUME_RULES=1
prep -top ntv_mem_stat_formal

[files]
rtl/pkg/ntv_pkg.sv
rtl/mem/ntv_mem_stat.sv
formal/memstat/ntv_mem_stat_formal.sv
