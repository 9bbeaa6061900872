[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang ntv_pkg.sv ntv_fifo.sv ntv_mbsyn_ringwr.sv ntv_mbsyn_ring_formal.sv --top ntv_mbsyn_ring_formal
prep -top ntv_mbsyn_ring_formal

[files]
../../../rtl/pkg/ntv_pkg.sv
../../../rtl/lib/ntv_fifo.sv
../../../rtl/mbsyn/ntv_mbsyn_ringwr.sv
ntv_mbsyn_ring_formal.sv
