-F ../../../rtl/common/common.f
-F ../../../rtl/lookup/exact.f
exact_path_model_pkg.sv
relocation_check.sv
search_path_check.sv
tb_exact_path.sv
