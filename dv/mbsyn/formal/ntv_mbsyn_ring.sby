[tasks]
bounded
inside
cover

[options]
bounded: mode bmc
bounded: depth 12
inside: mode prove
cover: mode cover
cover: depth 12

[engines]
bounded: smtbmc bitwuzla
inside: abc pdr
cover: smtbmc bitwuzla

[script]
~inside: read_slang ntv_pkg.sv ntv_fifo.sv ntv_mbsyn_ringwr.sv ntv_mbsyn_ring_formal.sv --top ntv_mbsyn_ring_formal
inside: read_slang ntv_pkg.sv ntv_fifo.sv ntv_mbsyn_ringwr.sv ntv_mbsyn_ring_formal.sv --top ntv_mbsyn_ring_formal -D NTV_RING_INSIDE_ONLY
prep -top ntv_mbsyn_ring_formal

[files]
../../../rtl/pkg/ntv_pkg.sv
../../../rtl/lib/ntv_fifo.sv
../../../rtl/mbsyn/ntv_mbsyn_ringwr.sv
ntv_mbsyn_ring_formal.sv
