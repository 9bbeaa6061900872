[tasks]
depth1
depth2
depth3
depth4
depth5
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc bitwuzla

[script]
depth1: read_slang ntv_fifo.sv ntv_fifo_formal.sv --top ntv_fifo_formal -G DEPTH=1
depth2: read_slang ntv_fifo.sv ntv_fifo_formal.sv --top ntv_fifo_formal -G DEPTH=2
depth3: read_slang ntv_fifo.sv ntv_fifo_formal.sv --top ntv_fifo_formal -G DEPTH=3
depth4: read_slang ntv_fifo.sv ntv_fifo_formal.sv --top ntv_fifo_formal -G DEPTH=4
depth5: read_slang ntv_fifo.sv ntv_fifo_formal.sv --top ntv_fifo_formal -G DEPTH=5
cover: read_slang ntv_fifo.sv ntv_fifo_formal.sv --top ntv_fifo_formal -G DEPTH=3
prep -top ntv_fifo_formal

[files]
rtl/lib/ntv_fifo.sv
formal/fifo/ntv_fifo_formal.sv
