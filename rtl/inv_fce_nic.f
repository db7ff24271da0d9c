-F common/common.f
-F lookup/exact.f
-F lookup/tcam.f
-F lookup/lookup.f
-F ctrl/ctrl.f
-F packet/ingress.f
-F packet/egress.f
top/inv_nic_route.sv
top/inv_fce_nic.sv
