-F ../../../rtl/common/common.f
-F ../../../rtl/ctrl/ctrl.f
../../../formal/stats/inv_stats_fv.sv
tb_stats.sv
