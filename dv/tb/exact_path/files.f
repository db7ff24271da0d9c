-F ../../../rtl/common/common.f
../../model/inv_gf2_pkg.sv
-F ../../../rtl/lookup/exact.f
exact_path_model_pkg.sv
fill_flag_check.sv
relocation_check.sv
search_path_check.sv
tb_exact_path.sv
