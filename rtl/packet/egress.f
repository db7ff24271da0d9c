+incdir+../common
inv_edit_pkg.sv
inv_edit_line.sv
inv_edit_disp.sv
inv_edit_excq.sv
inv_edit_shift.sv
inv_edit_rewrite.sv
inv_edit_ofifo.sv
inv_edit.sv
inv_excp.sv
