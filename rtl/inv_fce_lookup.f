-F common/common.f
-F lookup/exact.f
-F lookup/tcam.f
-F lookup/lookup.f
-F ctrl/ctrl.f
top/inv_fce_lookup.sv
