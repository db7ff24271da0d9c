-F ../../../rtl/common/common.f
-F ../../../rtl/lookup/tcam.f
../../../formal/tcam/tcam_atomic_check.sv
../common/inv_tb_pkg.sv
tcam_ref_pkg.sv
tb_tcam_path.sv
