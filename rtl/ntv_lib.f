rtl/lib/ntv_ram_pkg.sv
rtl/lib/sim/ntv_macro_sp_model.sv
rtl/lib/sim/ntv_macro_1r1w_model.sv
rtl/lib/sim/fakeram7_64x256.sv
rtl/lib/sim/fakeram7_128x64.sv
rtl/lib/sim/fakeram7_256x32.sv
rtl/lib/sim/fakeram7_256x256.sv
rtl/lib/sim/fakeregfile_32x46.sv
rtl/lib/sim/fakeregfile_64x64.sv
rtl/lib/sim/fakeregfile_128x64.sv
rtl/lib/ntv_ram_sp.sv
rtl/lib/ntv_ram_1r1w.sv
rtl/lib/ntv_fifo.sv
