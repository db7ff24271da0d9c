inv_profile.sv
inv_exact.sv
inv_cuckoo_search.sv
inv_cuckoo_slots.sv
inv_cuckoo_seq.sv
inv_cuckoo_fill.sv
inv_cuckoo.sv
inv_exact_issue.sv
inv_exact_path.sv
