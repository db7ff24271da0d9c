+incdir+../../rtl/common
+incdir+../../dv/tb/fce_nic
../../rtl/pkg/inv_pkg.sv
../../rtl/pkg/inv_reg_pkg.sv
../models/fakeram7_2048x39.sv
../models/fakeram7_256x256.sv
../models/fakeram7_256x32.sv
../models/fakeram7_256x34.sv
../models/fakeram7_128x64.sv
../models/fakeram7_64x256.sv
../models/fakeram7_64x21.sv
../models/fakeram7_64x25.sv
../models/fakeram7_64x28.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_64x64.sv
../models/fakeregfile_32x46.sv
inv_fce_nic.sv
../../dv/model/inv_gf2_pkg.sv
../../dv/model/inv_model_pkg.sv
../../dv/bfm/inv_axis_source_bfm.sv
../../dv/bfm/inv_axis_sink_bfm.sv
../../dv/bfm/inv_axil_master_bfm.sv
../../dv/bfm/inv_host_bfm.sv
../../dv/tb/fce_nic/tb_fce_nic.sv
