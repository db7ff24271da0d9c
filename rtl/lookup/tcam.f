inv_tcam_prio_stage.sv
inv_tcam_prio.sv
inv_tcam_slice.sv
inv_tcam_match.sv
inv_tcam.sv
inv_tcam_upd.sv
inv_tcam_path.sv
