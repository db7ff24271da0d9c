inv_stats_lane.sv
inv_stats.sv
inv_age.sv
inv_ctrl_axil.sv
inv_ctrl_regs.sv
inv_ctrl_seq.sv
inv_ctrl_queues.sv
inv_ctrl_counters.sv
inv_ctrl.sv
