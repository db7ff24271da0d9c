-F ../../../rtl/common/common.f
-F ../../../rtl/ctrl/ctrl.f
../../../formal/stats/inv_stats_fv.sv
+incdir+../common
../common/inv_tb_pkg.sv
tb_stats.sv
