-F ../../../rtl/inv_fce_nic.f
../../model/inv_gf2_pkg.sv
../../model/inv_model_pkg.sv
../../bfm/inv_axis_source_bfm.sv
../../bfm/inv_axis_sink_bfm.sv
../../bfm/inv_axil_master_bfm.sv
../../bfm/inv_host_bfm.sv
+incdir+.
+incdir+../common
tb_fce_nic.sv
