-F ../../../rtl/inv_fce_lookup.f
../../model/inv_gf2_pkg.sv
../../model/inv_model_pkg.sv
../../bfm/inv_key_driver_bfm.sv
../../bfm/inv_axil_master_bfm.sv
../../bfm/inv_host_bfm.sv
+incdir+.
+incdir+../common
tb_fce_lookup.sv
