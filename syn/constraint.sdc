# =============================================================================
# constraint.sdc : clock and port timing, ASAP7 at 450 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 2222

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every port meets a port of a neighbour unit on the same chip clock tree,
# which balances the neighbour's flops with ours, so the delays count from
# the clock arrival at the unit. After clock tree synthesis the flow refers
# each delay to the earliest or latest clock pin of the unit, whichever
# makes the check at hand harder at its corner (syn/port_reference.tcl).
#
# The budgets of the two sides of a port compose into one period. Each
# connection has an arrival time: the driving unit delivers its output by
# then, and the receiving unit takes the input one wire allowance later.
# The wire allowance also covers the one gate that two parent modules put
# between their parts. For hold, an output changes no earlier than
# hold_budget after the clock, and an input is taken to change no earlier
# than that.
set wire_budget    [expr {0.05 * $clk_period}]
set arrival_budget [expr {0.475 * $clk_period}]
set hold_budget    [expr {0.025 * $clk_period}]

set input_max  [expr {$arrival_budget + $wire_budget}]
set input_min  $hold_budget
set output_max [expr {$clk_period - $arrival_budget}]
set output_min [expr {-$hold_budget}]

if {$input_min > -$output_min
    || $clk_period - $output_max + $wire_budget - $input_max > 0.01} {
  error "constraint.sdc: the port budgets do not compose into one period"
}

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Connections with their own arrival time
# -----------------------------------------------------------------------------
# A path that runs through a unit from an input to an output crosses two
# connections in one cycle, so those connections get arrival times of their
# own, in the order of the path. Each row is an arrival time in ps, the
# driving unit and port, and every receiving unit and port in either
# variant. A row later than the default lists every receiver, because a
# receiver left out would take the input too early. A row earlier than the
# default tightens only its driver, so it may leave receivers out. The
# outputs of inv_ctrl to inv_stats and inv_age come from registers, and
# their rows keep the arrival time under which both receivers were laid out.
#
#   arrival  driver                             receivers
set connections {
  {  350  inv_cuckoo_seq/rule_op_o           {inv_lookup_cmd/exact_rule_op_i} }
  {  350  inv_cuckoo_seq/rule_op_valid_o     {inv_lookup_cmd/exact_rule_op_valid_i} }
  {  350  inv_tcam_upd/rule_op_o             {inv_lookup_cmd/tcam_rule_op_i} }
  {  350  inv_tcam_upd/rule_op_valid_o       {inv_lookup_cmd/tcam_rule_op_valid_i} }
  {  730  inv_lookup_cmd/rule_op_o           {inv_ctrl/lk_rule_op_i} }
  {  730  inv_lookup_cmd/rule_op_valid_o     {inv_ctrl/lk_rule_op_valid_i} }
  { 1050  inv_ctrl/age_op_o                  {inv_age/op_i} }
  { 1050  inv_ctrl/age_op_valid_o            {inv_age/op_valid_i} }
  { 1050  inv_ctrl/st_host_o                 {inv_stats/host_i} }
  { 1050  inv_ctrl/st_host_valid_o           {inv_stats/host_valid_i} }

  {  600  inv_ctrl/lk_rule_op_done_o         {inv_lookup_cmd/rule_op_done_i} }
  {  900  inv_lookup_cmd/exact_rule_op_done_o {inv_cuckoo_seq/rule_op_done_i} }
  {  900  inv_lookup_cmd/tcam_rule_op_done_o {inv_tcam_upd/rule_op_done_i} }

  {  800  inv_lookup_action/issue_valid_o    {inv_lookup_cmd/issue_valid_i inv_exact_issue/key_valid_i} }
  {  600  inv_lookup_action/issue_key_o      {inv_exact_issue/key_i} }
  {  600  inv_cuckoo_seq/slot_req_o          {inv_lookup_cmd/exact_slot_req_i} }
  {  600  inv_cuckoo_seq/slot_act_o          {inv_lookup_cmd/exact_slot_act_i} }
  {  600  inv_cuckoo_seq/slot_rule_o         {inv_lookup_cmd/exact_slot_rule_i} }
  {  600  inv_tcam_upd/slot_req_o            {inv_lookup_cmd/tcam_slot_req_i} }
  {  600  inv_tcam_upd/slot_act_o            {inv_lookup_cmd/tcam_slot_act_i} }
  {  600  inv_tcam_upd/slot_rule_o           {inv_lookup_cmd/tcam_slot_rule_i} }
  { 1250  inv_lookup_cmd/exact_slot_gnt_o    {inv_cuckoo_seq/slot_gnt_i inv_cuckoo_slots/gnt_i} }
  { 1250  inv_lookup_cmd/tcam_slot_gnt_o     {inv_tcam_upd/slot_gnt_i} }
  { 1250  inv_lookup_cmd/slot_gnt_o          {inv_lookup_action/slot_gnt_i} }
  { 1250  inv_lookup_cmd/slot_act_o          {inv_lookup_action/slot_act_i} }
  { 1250  inv_lookup_cmd/slot_rule_o         {inv_lookup_action/slot_rule_i} }
  { 1650  inv_cuckoo_seq/search_issue_o      {inv_cuckoo_search/read_issue_i} }
  { 1650  inv_tcam_upd/op_valid_o            {inv_tcam_match/op_valid_i} }
  {  800  inv_cuckoo_search/read_want_o      {inv_cuckoo_seq/search_want_i} }

  {  500  inv_tcam_upd/op_slot_o             {inv_tcam_match/op_slot_i} }
  {  500  inv_tcam_upd/op_retire_slot_o      {inv_tcam_match/op_retire_slot_i} }
  { 1250  inv_tcam_match/slot_valid_o        {inv_tcam_upd/slot_valid_i} }
  { 1290  inv_tcam_match/slot_rule_o         {inv_tcam_upd/slot_rule_i} }
  { 1250  inv_tcam_match/retire_valid_o      {inv_tcam_upd/retire_valid_i} }
  { 1290  inv_tcam_match/retire_rule_o       {inv_tcam_upd/retire_rule_i} }
  { 1650  inv_tcam_upd/walk_start_o          {inv_tcam_match/walk_start_i inv_tcam_slice/walk_start_i} }
  {  700  inv_tcam_slice/walk_busy_o         {inv_tcam_match/walk_busy_i} }
  { 1250  inv_tcam_match/walk_busy_o         {inv_tcam_upd/walk_busy_i} }

  {  600  inv_exact/ready_o                  {inv_exact_issue/bank_ready_i} }
  {  900  inv_exact_issue/ready_o            {inv_cuckoo_seq/ready_i inv_lookup_cmd/exact_ready_i} }
  {  600  inv_tcam_match/ready_o             {inv_lookup_cmd/tcam_ready_i} }
  {  600  inv_ctrl/lk_cmd_valid_o            {inv_lookup_cmd/cmd_valid_i} }
  {  600  inv_lookup_cmd/cmd_o               {inv_cuckoo_seq/cmd_i inv_exact_issue/cmd_key_i} }
  {  600  inv_lookup_cmd/exact_cmd_valid_o   {inv_cuckoo_seq/cmd_valid_i} }
  { 1300  inv_lookup_cmd/cmd_ready_o         {inv_ctrl/lk_cmd_ready_i} }
  { 1300  inv_lookup_cmd/ready_o             {inv_nic_route/lookup_ready_i inv_pipe_port/lookup_ready_i} }
  { 1400  inv_cuckoo_seq/prof_set_o          {inv_profile/set_i} }
  { 1300  inv_exact_issue/profile_key_o      {inv_profile/key_i} }

  {  600  inv_cuckoo_seq/bank_o              {inv_cuckoo_slots/bank_i inv_cuckoo_fill/bank_i} }
  {  600  inv_cuckoo_search/query_row_o      {inv_cuckoo_fill/query_row_i} }
  { 1400  inv_cuckoo_fill/full_o             {inv_cuckoo_search/full_i} }
  {  600  inv_cuckoo_slots/cap_row_o         {inv_cuckoo_seq/cap_row_i} }
  {  600  inv_cuckoo_slots/match_o           {inv_cuckoo_seq/match_i} }
  {  600  inv_cuckoo_slots/busy_o            {inv_cuckoo_seq/slots_busy_i} }
  {  600  inv_profile/seed_o                 {inv_cuckoo_seq/seed_i} }
  { 1200  inv_cuckoo_seq/search_start_o      {inv_cuckoo_search/start_i} }
  { 1100  inv_cuckoo_seq/search_seed_o       {inv_cuckoo_search/seed_i} }
  { 1150  inv_cuckoo_slots/acc_read_next_o   {inv_exact/acc_read_next_i} }
  { 1150  inv_cuckoo_slots/acc_read_o        {inv_exact/acc_read_i} }
  { 1150  inv_cuckoo_slots/acc_write_a_next_o {inv_exact/acc_write_a_next_i} }
  { 1150  inv_cuckoo_slots/acc_write_a_o     {inv_exact/acc_write_a_i inv_cuckoo_fill/write_a_i} }
  { 1150  inv_cuckoo_slots/acc_write_b_next_o {inv_exact/acc_write_b_next_i} }
  { 1150  inv_cuckoo_slots/acc_write_b_o     {inv_exact/acc_write_b_i inv_cuckoo_fill/write_b_i} }
  { 1150  inv_cuckoo_slots/probe_o           {inv_exact/probe_i} }
  { 1150  inv_cuckoo_slots/stash_write_o     {inv_exact/stash_write_i} }

  {  500  inv_ctrl/cfg_o                     {inv_edit_disp/miss_queue_i inv_edit_disp/miss_to_queue_i
                                              inv_excp/cfg_i inv_age/tick_i inv_pipe_port/reserve_i} }
  { 1050  inv_edit_line/due_o                {inv_edit_disp/due_i} }
  {  900  inv_edit_line/start_seq_o          {inv_edit_disp/start_seq_i} }
  {  750  inv_edit_line/end_o                {inv_edit_disp/end_i} }
  {  750  inv_edit_line/end_valid_o          {inv_edit_disp/end_valid_i} }
  {  700  inv_edit_ofifo/free_o              {inv_edit_disp/out_free_i} }
  {  750  inv_edit_shift/room_plain_o        {inv_edit_disp/room_plain_i} }
  {  750  inv_edit_shift/room_push_o         {inv_edit_disp/room_push_i} }
  {  600  inv_stats/fop_full_o               {inv_edit_disp/fop_full_i inv_pipe_port/fop_full_i} }
  {  500  inv_lookup_action/result_o         {inv_nic_route/result_src_i} }
  {  500  inv_lookup_action/result_valid_o   {inv_nic_route/result_valid_i} }
  {  800  inv_nic_route/res_valid_o          {inv_edit_disp/res_valid_i} }
  { 1500  inv_edit_disp/frame_o              {inv_edit_ofifo/reserve_beats_i inv_edit_shift/frame_i} }
  { 1500  inv_edit_disp/frame_valid_o        {inv_edit_ofifo/reserve_valid_i inv_edit_shift/frame_valid_i} }
  { 1550  inv_edit_disp/record_o             {inv_edit_excq/record_i} }
  { 1550  inv_edit_disp/record_valid_o       {inv_edit_excq/record_valid_i} }
  { 1550  inv_edit_disp/record_length_o      {inv_edit_excq/record_length_i} }
  { 1550  inv_edit_disp/record_ready_o       {inv_edit_excq/record_ready_i} }
  { 1550  inv_edit_disp/resolve_valid_o      {inv_edit_excq/resolve_valid_i} }
  { 1550  inv_edit_disp/resolve_length_o     {inv_edit_excq/resolve_length_i} }
  { 1550  inv_edit_disp/resolve_send_o       {inv_edit_excq/resolve_send_i} }
  { 1400  inv_edit_disp/end_pop_o            {inv_edit_line/end_pop_i} }
  {  900  inv_edit_disp/fop_valid_o          {inv_stats/fop_valid_i} }
  {  900  inv_pipe_port/fop_valid_o          {inv_stats/fop_valid_i} }
  { 1400  inv_pipe_port/key_accept_o         {inv_lookup_action/key_valid_i inv_lookup_cmd/key_valid_i} }

  {  700  inv_ctrl/graph_rd_addr_o           {inv_parse_graph/reg_rd_addr_i} }
  { 1650  inv_parse_graph/reg_rd_data_o      {inv_ctrl/graph_rd_data_i} }
  { 1550  inv_parse_graph/reg_rd_error_o     {inv_ctrl/graph_rd_error_i} }
  {  550  inv_ctrl/graph_wr_addr_o           {inv_parse_graph/reg_wr_addr_i} }
  {  550  inv_ctrl/graph_wr_data_o           {inv_parse_graph/reg_wr_data_i} }
  {  700  inv_ctrl/graph_wr_valid_o          {inv_parse_graph/reg_wr_valid_i} }
  { 1600  inv_parse_graph/reg_wr_error_o     {inv_ctrl/graph_wr_error_i} }
  {  400  inv_parse_graph/graph_o            {inv_ingress/graph_i} }
}

# A unit laid out alone sets the rows that name it. A port that two rows
# name as a receiver takes the later arrival.
proc unit_ports {design port} {
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    error "constraint.sdc: $design has no port $port"
  }
  return $ports
}

set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
set input_arrival [dict create]
foreach row $connections {
  lassign $row arrival driver receivers
  if {$arrival <= 0 || $arrival + $wire_budget >= $clk_period} {
    error "constraint.sdc: arrival $arrival of $driver leaves no time to one side"
  }
  lassign [split $driver /] unit port
  if {$unit == $design} {
    set_output_delay -clock clk_i -max [expr {$clk_period - $arrival}] [unit_ports $design $port]
  }
  foreach receiver $receivers {
    lassign [split $receiver /] unit port
    if {$unit == $design} {
      if {![dict exists $input_arrival $port] || [dict get $input_arrival $port] < $arrival} {
        dict set input_arrival $port $arrival
      }
    }
  }
}
dict for {port arrival} $input_arrival {
  set_input_delay -clock clk_i -max [expr {$arrival + $wire_budget}] [unit_ports $design $port]
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# At a top, rst_ni only clears the two synchronizer flops, asynchronously,
# and its release is resampled there, so that arc has no timing relation to
# the clock. The synchronized reset behind them is timed in full after
# placement. A unit laid out alone takes an already synchronized rst_ni,
# which stays timed like any other input.
set reset_sync [get_cells -quiet {u_rst_sync.*}]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_ni] -to $reset_sync
}
