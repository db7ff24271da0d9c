-F common/common.f
-F lookup/exact.f
-F lookup/tcam.f
-F lookup/lookup.f
-F ctrl/ctrl.f
top/inv_pipe_port.sv
top/inv_fce_lookup.sv
