// =============================================================================
// inv_exact_path.sv : exact-match banks with their update engine
// =============================================================================

`include "inv_assert.svh"

module inv_exact_path
  import inv_pkg::*;
#(
    parameter int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    parameter int unsigned RULE_IDS     = rule_ids(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES_DEF)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          ready_o,
    input  logic                          key_valid_i,
    input  inv_key_t                      key_i,
    output inv_bank_hit_t [NUM_BANKS-1:0] hit_o,
    // engine interface
    input  logic                          cmd_valid_i,
    input  inv_cmd_t                      cmd_i,
    output logic                          cmd_done_o,
    output inv_status_e                   cmd_status_o,
    output logic          [    CNT_W-1:0] cmd_data_o,
    output logic                          slot_req_o,
    input  logic                          slot_gnt_i,
    output logic                          slot_act_o,
    output logic          [RULE_ID_W-1:0] slot_rule_o,
    output logic                          slot_drain_o,
    output logic                          rule_op_valid_o,
    output inv_rule_op_t                  rule_op_o,
    input  logic                          rule_op_done_i
);

  localparam int unsigned ROW_BITS = $clog2(bank_rows(BANK_ENTRIES));
  localparam int unsigned STASH_W = $clog2(STASH_ENTRIES);
  localparam int unsigned CANDIDATES = 2 * WAYS + STASH_ENTRIES;

  // ===========================================================================
  // Profiles and masked keys, stage 1
  // ===========================================================================
  inv_key_t                           profile_key;
  logic                               prof_set;
  logic         [   BANK_W-1:0]       prof_bank;
  inv_profile_t                       prof;
  inv_key_t     [NUM_BANKS-1:0]       masked_key;
  logic         [NUM_BANKS-1:0][31:0] seed;
  logic                               lookup_s1;
  logic         [NUM_BANKS-1:0]       bank_ready;

  inv_exact_issue #(
      .NUM_BANKS(NUM_BANKS)
  ) u_issue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .key_valid_i  (key_valid_i),
      .key_i        (key_i),
      .cmd_key_i    (cmd_i.key),
      .bank_ready_i (bank_ready),
      .profile_key_o(profile_key),
      .lookup_o     (lookup_s1),
      .ready_o      (ready_o)
  );

  inv_profile #(
      .NUM_BANKS(NUM_BANKS)
  ) u_profile (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .set_i        (prof_set),
      .set_bank_i   (prof_bank),
      .set_profile_i(prof),
      .key_i        (profile_key),
      .masked_key_o (masked_key),
      .seed_o       (seed)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic             [NUM_BANKS-1:0]                    probe;
  logic             [NUM_BANKS-1:0]                    acc_read;
  logic             [NUM_BANKS-1:0]                    acc_write_a;
  logic             [NUM_BANKS-1:0]                    acc_write_b;
  logic             [NUM_BANKS-1:0]                    acc_read_next;
  logic             [NUM_BANKS-1:0]                    acc_write_a_next;
  logic             [NUM_BANKS-1:0]                    acc_write_b_next;
  logic             [NUM_BANKS-1:0]                    stash_write;
  logic             [ ROW_BITS-1:0]                    acc_row_a;
  logic             [ ROW_BITS-1:0]                    acc_row_b;
  inv_bucket_t                                         acc_wdata;
  logic             [  STASH_W-1:0]                    stash_idx;
  inv_exact_entry_t                                    stash_wdata;
  logic             [NUM_BANKS-1:0][STASH_ENTRIES-1:0] stash_valid;
  logic             [NUM_BANKS-1:0][     ROW_BITS-1:0] probe_bucket_a;
  logic             [NUM_BANKS-1:0][     ROW_BITS-1:0] probe_bucket_b;
  inv_key_t         [NUM_BANKS-1:0]                    probe_key;
  inv_bucket_t      [NUM_BANKS-1:0]                    row_a;
  inv_bucket_t      [NUM_BANKS-1:0]                    row_b;
  logic             [NUM_BANKS-1:0][   CANDIDATES-1:0] match;
  inv_bank_hit_t    [NUM_BANKS-1:0]                    probe_hit;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    inv_exact #(
        .BANK_ENTRIES(BANK_ENTRIES)
    ) u_exact (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .ready_o         (bank_ready[bank]),
        .lookup_i        (lookup_s1),
        .probe_i         (probe[bank]),
        .masked_key_i    (masked_key[bank]),
        .seed_i          (seed[bank]),
        .acc_read_i      (acc_read[bank]),
        .acc_write_a_i   (acc_write_a[bank]),
        .acc_write_b_i   (acc_write_b[bank]),
        .acc_read_next_i   (acc_read_next[bank]),
        .acc_write_a_next_i(acc_write_a_next[bank]),
        .acc_write_b_next_i(acc_write_b_next[bank]),
        .acc_row_a_i     (acc_row_a),
        .acc_row_b_i     (acc_row_b),
        .acc_wdata_i     (acc_wdata),
        .stash_write_i   (stash_write[bank]),
        .stash_idx_i     (stash_idx),
        .stash_wdata_i   (stash_wdata),
        .stash_valid_o   (stash_valid[bank]),
        .probe_bucket_a_o(probe_bucket_a[bank]),
        .probe_bucket_b_o(probe_bucket_b[bank]),
        .probe_key_o     (probe_key[bank]),
        .row_a_o         (row_a[bank]),
        .row_b_o         (row_b[bank]),
        .match_o         (match[bank]),
        .probe_hit_o     (probe_hit[bank]),
        .hit_o           (hit_o[bank])
    );
  end

  // ===========================================================================
  // Engine
  // ===========================================================================
  inv_cuckoo #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES),
      .RULE_IDS    (RULE_IDS)
  ) u_cuckoo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (ready_o),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_i           (cmd_i),
      .cmd_done_o      (cmd_done_o),
      .cmd_status_o    (cmd_status_o),
      .cmd_data_o      (cmd_data_o),
      .slot_req_o      (slot_req_o),
      .slot_gnt_i      (slot_gnt_i),
      .slot_act_o      (slot_act_o),
      .slot_rule_o     (slot_rule_o),
      .slot_drain_o    (slot_drain_o),
      .rule_op_valid_o (rule_op_valid_o),
      .rule_op_o       (rule_op_o),
      .rule_op_done_i  (rule_op_done_i),
      .prof_set_o      (prof_set),
      .prof_bank_o     (prof_bank),
      .prof_o          (prof),
      .seed_i          (seed),
      .probe_o         (probe),
      .acc_read_o      (acc_read),
      .acc_write_a_o   (acc_write_a),
      .acc_write_b_o   (acc_write_b),
      .acc_read_next_o   (acc_read_next),
      .acc_write_a_next_o(acc_write_a_next),
      .acc_write_b_next_o(acc_write_b_next),
      .stash_write_o   (stash_write),
      .acc_row_a_o     (acc_row_a),
      .acc_row_b_o     (acc_row_b),
      .acc_wdata_o     (acc_wdata),
      .stash_idx_o     (stash_idx),
      .stash_wdata_o   (stash_wdata),
      .stash_valid_i   (stash_valid),
      .probe_bucket_a_i(probe_bucket_a),
      .probe_bucket_b_i(probe_bucket_b),
      .probe_key_i     (probe_key),
      .row_a_i         (row_a),
      .row_b_i         (row_b),
      .match_i         (match),
      .probe_hit_i     (probe_hit)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(exact_path_key_after_ready, key_valid_i |-> ready_o)
  `INV_ASSERT(exact_path_cmd_after_ready, cmd_valid_i |-> ready_o)
  `INV_ASSERT_NEVER(exact_path_grant_with_key, slot_gnt_i && key_valid_i)

endmodule
