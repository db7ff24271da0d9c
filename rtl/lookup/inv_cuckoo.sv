// =============================================================================
// inv_cuckoo.sv : exact-table command engine
// =============================================================================

`include "inv_assert.svh"

module inv_cuckoo
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    parameter  int unsigned RULE_IDS     = rule_ids(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES_DEF),
    localparam int unsigned ROW_BITS     = $clog2(bank_rows(BANK_ENTRIES)),
    localparam int unsigned STASH_W      = $clog2(STASH_ENTRIES),
    localparam int unsigned CANDIDATES   = 2 * WAYS + STASH_ENTRIES
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                ready_i,
    // commands
    input  logic                                                cmd_valid_i,
    input  inv_cmd_t                                            cmd_i,
    output logic                                                cmd_done_o,
    output inv_status_e                                         cmd_status_o,
    output logic             [    CNT_W-1:0]                    cmd_data_o,
    output logic                                                slot_req_o,
    input  logic                                                slot_gnt_i,
    output logic                                                slot_act_o,
    output logic             [RULE_ID_W-1:0]                    slot_rule_o,
    output logic                                                slot_drain_o,
    output logic                                                rule_op_valid_o,
    output inv_rule_op_t                                        rule_op_o,
    input  logic                                                rule_op_done_i,
    // profiles
    output logic                                                prof_set_o,
    output logic             [   BANK_W-1:0]                    prof_bank_o,
    output inv_profile_t                                        prof_o,
    input  logic             [NUM_BANKS-1:0][             31:0] seed_i,
    // bank access, probe at stage 1, the rest at the lookup stage
    output logic             [NUM_BANKS-1:0]                    probe_o,
    output logic             [NUM_BANKS-1:0]                    acc_read_o,
    output logic             [NUM_BANKS-1:0]                    acc_write_a_o,
    output logic             [NUM_BANKS-1:0]                    acc_write_b_o,
    output logic             [NUM_BANKS-1:0]                    acc_read_next_o,
    output logic             [NUM_BANKS-1:0]                    acc_write_a_next_o,
    output logic             [NUM_BANKS-1:0]                    acc_write_b_next_o,
    output logic             [NUM_BANKS-1:0]                    stash_write_o,
    output logic             [ ROW_BITS-1:0]                    acc_row_a_o,
    output logic             [ ROW_BITS-1:0]                    acc_row_b_o,
    output inv_bucket_t                                         acc_wdata_o,
    output logic             [  STASH_W-1:0]                    stash_idx_o,
    output inv_exact_entry_t                                    stash_wdata_o,
    // bank results
    input  logic             [NUM_BANKS-1:0][STASH_ENTRIES-1:0] stash_valid_i,
    input  logic             [NUM_BANKS-1:0][     ROW_BITS-1:0] probe_bucket_a_i,
    input  logic             [NUM_BANKS-1:0][     ROW_BITS-1:0] probe_bucket_b_i,
    input  inv_key_t         [NUM_BANKS-1:0]                    probe_key_i,
    input  inv_bucket_t      [NUM_BANKS-1:0]                    row_a_i,
    input  inv_bucket_t      [NUM_BANKS-1:0]                    row_b_i,
    input  logic             [NUM_BANKS-1:0][   CANDIDATES-1:0] match_i,
    input  inv_bank_hit_t    [NUM_BANKS-1:0]                    probe_hit_i
);

  localparam int unsigned MAX_MOVES = 4;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned PAIR_W = 2 * MAX_MOVES;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned BANK_SEL_W = $clog2(NUM_BANKS);

  // ===========================================================================
  // Connections
  // ===========================================================================
  logic        [BANK_SEL_W-1:0]                             bank;
  logic                                                     op_probe;
  logic                                                     op_read;
  logic                                                     op_write_a;
  logic                                                     op_write_b;
  logic                                                     op_stash;
  logic                                                     op_search;
  logic        [   LEVEL_W-1:0]                             op_level;
  logic        [    PAIR_W-1:0]                             op_pair;
  logic        [           1:0]                             op_node_valid;
  logic        [  ROW_BITS-1:0]                             op_row_a;
  logic        [  ROW_BITS-1:0]                             op_row_b;
  logic        [   STASH_W-1:0]                             op_stash_idx;
  inv_bucket_t                                              wdata;

  // probe results
  logic        [  ROW_BITS-1:0]                             root_bucket_a;
  logic        [  ROW_BITS-1:0]                             root_bucket_b;
  inv_key_t                                                 probe_key;
  logic        [CANDIDATES-1:0]                             match;
  logic        [ RULE_ID_W-1:0]                             found_rule;
  logic                                                     probe_back;

  // rows of the last probe or read, by half
  inv_bucket_t [           1:0]                             cap_row;
  logic                                                     cap_valid;
  logic                                                     cap_search;
  logic        [   LEVEL_W-1:0]                             cap_level;
  logic        [    PAIR_W-1:0]                             cap_pair;
  logic        [           1:0]                             cap_node_valid;
  logic                                                     slots_busy;
  logic                                                     write_settling;
  logic                                                     write_in_flight;

  // kick search
  logic                                                     search_start;
  logic        [          31:0]                             search_seed;
  logic                                                     search_read_want;
  logic        [  ROW_BITS-1:0]                             search_row_a;
  logic        [  ROW_BITS-1:0]                             search_row_b;
  logic        [   LEVEL_W-1:0]                             search_level;
  logic        [    PAIR_W-1:0]                             search_pair;
  logic        [           1:0]                             search_node_valid;
  logic                                                     search_issue;
  logic                                                     search_cap;
  logic                                                     search_done;
  logic                                                     search_found;
  logic        [   LEVEL_W-1:0]                             search_len;
  logic                                                     search_half;
  logic        [   MAX_MOVES:1][ROW_BITS-1:0]               search_bucket;
  logic        [   MAX_MOVES:0][   WAY_W-1:0]               search_way;
  logic        [           1:0][    WAYS-1:0][ROW_BITS-1:0] query_row;
  logic        [           1:0][    WAYS-1:0]               query_full;

  // ===========================================================================
  // Command sequencer
  // ===========================================================================
  inv_cuckoo_seq #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES),
      .RULE_IDS    (RULE_IDS)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ready_i            (ready_i),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .cmd_done_o         (cmd_done_o),
      .cmd_status_o       (cmd_status_o),
      .slot_req_o         (slot_req_o),
      .slot_gnt_i         (slot_gnt_i),
      .slot_act_o         (slot_act_o),
      .slot_rule_o        (slot_rule_o),
      .slot_drain_o       (slot_drain_o),
      .rule_op_valid_o    (rule_op_valid_o),
      .rule_op_o          (rule_op_o),
      .rule_op_done_i     (rule_op_done_i),
      .prof_set_o         (prof_set_o),
      .seed_i             (seed_i),
      .stash_valid_i      (stash_valid_i),
      .bank_o             (bank),
      .op_probe_o         (op_probe),
      .op_read_o          (op_read),
      .op_write_a_o       (op_write_a),
      .op_write_b_o       (op_write_b),
      .op_stash_o         (op_stash),
      .op_search_o        (op_search),
      .op_level_o         (op_level),
      .op_pair_o          (op_pair),
      .op_node_valid_o    (op_node_valid),
      .op_row_a_o         (op_row_a),
      .op_row_b_o         (op_row_b),
      .op_stash_idx_o     (op_stash_idx),
      .wdata_o            (wdata),
      .root_bucket_a_i    (root_bucket_a),
      .root_bucket_b_i    (root_bucket_b),
      .probe_key_i        (probe_key),
      .match_i            (match),
      .found_rule_i       (found_rule),
      .probe_done_i       (probe_back),
      .cap_row_i          (cap_row),
      .cap_valid_i        (cap_valid),
      .slots_busy_i       (slots_busy),
      .write_settling_i   (write_settling),
      .write_pending_i    (write_in_flight),
      .search_start_o     (search_start),
      .search_seed_o      (search_seed),
      .search_want_i      (search_read_want),
      .search_row_a_i     (search_row_a),
      .search_row_b_i     (search_row_b),
      .search_level_i     (search_level),
      .search_pair_i      (search_pair),
      .search_node_valid_i(search_node_valid),
      .search_issue_o     (search_issue),
      .search_done_i      (search_done),
      .search_found_i     (search_found),
      .search_len_i       (search_len),
      .search_half_i      (search_half),
      .search_bucket_i    (search_bucket),
      .search_way_i       (search_way)
  );

  // ===========================================================================
  // Kick search
  // ===========================================================================
  assign search_cap = cap_valid && cap_search;

  inv_cuckoo_search #(
      .BANK_ENTRIES(BANK_ENTRIES)
  ) u_search (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (search_start),
      .bucket_a_i       (root_bucket_a),
      .bucket_b_i       (root_bucket_b),
      .seed_i           (search_seed),
      .read_want_o      (search_read_want),
      .read_row_a_o     (search_row_a),
      .read_row_b_o     (search_row_b),
      .read_level_o     (search_level),
      .read_pair_o      (search_pair),
      .read_node_valid_o(search_node_valid),
      .read_issue_i     (search_issue),
      .cap_valid_i      (search_cap),
      .cap_level_i      (cap_level),
      .cap_pair_i       (cap_pair),
      .cap_node_valid_i (cap_node_valid),
      .cap_row_i        (cap_row),
      .query_row_o      (query_row),
      .full_i           (query_full),
      .done_o           (search_done),
      .found_o          (search_found),
      .path_len_o       (search_len),
      .path_half_o      (search_half),
      .path_bucket_o    (search_bucket),
      .path_way_o       (search_way)
  );

  // ===========================================================================
  // Full flags
  // ===========================================================================
  inv_cuckoo_fill #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES)
  ) u_fill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_a_i  (acc_write_a_o),
      .write_b_i  (acc_write_b_o),
      .row_a_i    (acc_row_a_o),
      .row_b_i    (acc_row_b_o),
      .wdata_i    (wdata),
      .bank_i     (bank),
      .query_row_i(query_row),
      .full_o     (query_full)
  );

  // ===========================================================================
  // Slot pipeline and captures
  // ===========================================================================
  inv_cuckoo_slots #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bank_i          (bank),
      .gnt_i           (slot_gnt_i),
      .op_probe_i      (op_probe),
      .op_read_i       (op_read),
      .op_write_a_i    (op_write_a),
      .op_write_b_i    (op_write_b),
      .op_stash_i      (op_stash),
      .op_search_i     (op_search),
      .op_level_i      (op_level),
      .op_pair_i       (op_pair),
      .op_node_valid_i (op_node_valid),
      .op_row_a_i      (op_row_a),
      .op_row_b_i      (op_row_b),
      .op_stash_idx_i  (op_stash_idx),
      .probe_o         (probe_o),
      .acc_read_o      (acc_read_o),
      .acc_write_a_o   (acc_write_a_o),
      .acc_write_b_o   (acc_write_b_o),
      .acc_read_next_o   (acc_read_next_o),
      .acc_write_a_next_o(acc_write_a_next_o),
      .acc_write_b_next_o(acc_write_b_next_o),
      .stash_write_o   (stash_write_o),
      .acc_row_a_o     (acc_row_a_o),
      .acc_row_b_o     (acc_row_b_o),
      .stash_idx_o     (stash_idx_o),
      .probe_bucket_a_i(probe_bucket_a_i),
      .probe_bucket_b_i(probe_bucket_b_i),
      .probe_key_i     (probe_key_i),
      .row_a_i         (row_a_i),
      .row_b_i         (row_b_i),
      .match_i         (match_i),
      .probe_hit_i     (probe_hit_i),
      .root_bucket_a_o (root_bucket_a),
      .root_bucket_b_o (root_bucket_b),
      .probe_key_o     (probe_key),
      .match_o         (match),
      .found_rule_o    (found_rule),
      .probe_done_o    (probe_back),
      .cap_row_o       (cap_row),
      .cap_valid_o     (cap_valid),
      .cap_search_o    (cap_search),
      .cap_level_o     (cap_level),
      .cap_pair_o      (cap_pair),
      .cap_node_valid_o(cap_node_valid),
      .busy_o          (slots_busy),
      .write_settling_o(write_settling),
      .write_pending_o (write_in_flight)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign cmd_data_o    = '0;
  assign prof_bank_o   = cmd_i.bank;
  assign prof_o        = cmd_i.profile;
  assign acc_wdata_o   = wdata;
  assign stash_wdata_o = wdata[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(cuckoo_banks_in_range, (NUM_BANKS >= 2) && (NUM_BANKS <= MAX_BANKS))
  `INV_ASSERT_INIT(cuckoo_rule_ids_fit, RULE_IDS <= (1 << RULE_ID_W))

endmodule
