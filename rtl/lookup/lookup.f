inv_drain.sv
inv_resolve.sv
inv_lookup.sv
