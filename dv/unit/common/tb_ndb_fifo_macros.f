+define+NDB_RAM_MACROS
../../../rtl/common/ndb_ram_1r1w_macro.sv
../../../rtl/sim/fakeregfile_128x64.sv
../../../rtl/sim/fakeregfile_64x64.sv
../../../rtl/sim/fakeregfile_32x46.sv
-F tb_ndb_fifo.f
