inv_parser.sv
inv_ingress.sv
inv_key_arb.sv
