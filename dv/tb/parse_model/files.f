../../../rtl/pkg/inv_pkg.sv
../../model/inv_model_pkg.sv
tb_parse_model.sv
