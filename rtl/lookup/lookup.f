inv_drain.sv
inv_resolve.sv
inv_lookup_cmd.sv
inv_lookup_action.sv
inv_lookup.sv
