+define+NDB_RAM_MACROS
../../../rtl/common/ndb_ram_sp_macro.sv
../../../rtl/common/ndb_ram_1r1w_macro.sv
../../../rtl/sim/fakeram7_256x256.sv
../../../rtl/sim/fakeram7_64x256.sv
../../../rtl/sim/fakeram7_256x32.sv
../../../rtl/sim/fakeram7_256x34.sv
../../../rtl/sim/fakeram7_2048x39.sv
../../../rtl/sim/fakeram7_128x64.sv
../../../rtl/sim/fakeram7_64x21.sv
../../../rtl/sim/fakeram7_64x25.sv
../../../rtl/sim/fakeram7_64x28.sv
../../../rtl/sim/fakeregfile_128x64.sv
../../../rtl/sim/fakeregfile_64x64.sv
../../../rtl/sim/fakeregfile_32x46.sv
-F tb_ndb_ram.f
