-F ../../../rtl/common/common.f
../../model/inv_gf2_pkg.sv
-F ../../../rtl/lookup/exact.f
-F ../../../rtl/lookup/tcam.f
-F ../../../rtl/lookup/lookup.f
../common/inv_tb_pkg.sv
lookup_model_pkg.sv
tb_lookup.sv
