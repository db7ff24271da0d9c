+define+INV_ASAP7
-F ../../../rtl/common/common.f
../../../rtl/asap7/inv_asap7_pkg.sv
../../../rtl/asap7/inv_ram_sp_asap7.sv
../../../rtl/asap7/inv_ram_1r1w_asap7.sv
../../../syn/models/fakeram7_256x256.sv
../../../syn/models/fakeram7_64x256.sv
../../../syn/models/fakeram7_2048x39.sv
../../../syn/models/fakeregfile_64x64.sv
../../../syn/models/fakeregfile_128x64.sv
../../../syn/models/fakeram7_256x32.sv
../../../syn/models/fakeram7_256x34.sv
../../../syn/models/fakeram7_128x64.sv
../../../syn/models/fakeram7_64x21.sv
../../../syn/models/fakeram7_64x25.sv
../../../syn/models/fakeram7_64x28.sv
../../../syn/models/fakeregfile_32x46.sv
