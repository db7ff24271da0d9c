inv_parse_pkg.sv
inv_parse_graph.sv
inv_parse_step.sv
inv_parser.sv
inv_ingress.sv
inv_key_arb.sv
