// =============================================================================
// inv_cuckoo_slots.sv : engine slot pipeline and probe captures
// =============================================================================

`include "inv_assert.svh"

module inv_cuckoo_slots
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    localparam int unsigned ROW_BITS     = $clog2(bank_rows(BANK_ENTRIES)),
    localparam int unsigned STASH_W      = $clog2(STASH_ENTRIES),
    localparam int unsigned CANDIDATES   = 2 * WAYS + STASH_ENTRIES,
    localparam int unsigned LEVEL_W      = 3,
    localparam int unsigned PAIR_W       = 8,
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic          [BANK_SEL_W-1:0]                 bank_i,
    // op held by the engine, taken by a grant
    input  logic                                           gnt_i,
    input  logic                                           op_probe_i,
    input  logic                                           op_read_i,
    input  logic                                           op_write_a_i,
    input  logic                                           op_write_b_i,
    input  logic                                           op_stash_i,
    input  logic                                           op_search_i,
    input  logic          [   LEVEL_W-1:0]                 op_level_i,
    input  logic          [    PAIR_W-1:0]                 op_pair_i,
    input  logic          [           1:0]                 op_node_valid_i,
    input  logic          [  ROW_BITS-1:0]                 op_row_a_i,
    input  logic          [  ROW_BITS-1:0]                 op_row_b_i,
    input  logic          [   STASH_W-1:0]                 op_stash_idx_i,
    // bank access, probe at stage 1, the rest at the lookup stage
    output logic          [ NUM_BANKS-1:0]                 probe_o,
    output logic          [ NUM_BANKS-1:0]                 acc_read_o,
    output logic          [ NUM_BANKS-1:0]                 acc_write_a_o,
    output logic          [ NUM_BANKS-1:0]                 acc_write_b_o,
    output logic          [ NUM_BANKS-1:0]                 stash_write_o,
    output logic          [ NUM_BANKS-1:0]                 acc_read_next_o,
    output logic          [ NUM_BANKS-1:0]                 acc_write_a_next_o,
    output logic          [ NUM_BANKS-1:0]                 acc_write_b_next_o,
    output logic          [  ROW_BITS-1:0]                 acc_row_a_o,
    output logic          [  ROW_BITS-1:0]                 acc_row_b_o,
    output logic          [   STASH_W-1:0]                 stash_idx_o,
    // bank results
    input  logic          [ NUM_BANKS-1:0][  ROW_BITS-1:0] probe_bucket_a_i,
    input  logic          [ NUM_BANKS-1:0][  ROW_BITS-1:0] probe_bucket_b_i,
    input  inv_key_t      [ NUM_BANKS-1:0]                 probe_key_i,
    input  inv_bucket_t   [ NUM_BANKS-1:0]                 row_a_i,
    input  inv_bucket_t   [ NUM_BANKS-1:0]                 row_b_i,
    input  logic          [ NUM_BANKS-1:0][CANDIDATES-1:0] match_i,
    input  inv_bank_hit_t [ NUM_BANKS-1:0]                 probe_hit_i,
    // captured probe results
    output logic          [  ROW_BITS-1:0]                 root_bucket_a_o,
    output logic          [  ROW_BITS-1:0]                 root_bucket_b_o,
    output inv_key_t                                       probe_key_o,
    output logic          [CANDIDATES-1:0]                 match_o,
    output logic          [ RULE_ID_W-1:0]                 found_rule_o,
    output logic                                           probe_done_o,
    // rows of the last probe or read, by half
    output inv_bucket_t   [           1:0]                 cap_row_o,
    output logic                                           cap_valid_o,
    output logic                                           cap_search_o,
    output logic          [   LEVEL_W-1:0]                 cap_level_o,
    output logic          [    PAIR_W-1:0]                 cap_pair_o,
    output logic          [           1:0]                 cap_node_valid_o,
    // slots in flight
    output logic                                           busy_o,
    output logic                                           write_settling_o,
    output logic                                           write_pending_o
);

  localparam int unsigned STAGES = 6;

  typedef struct packed {
    logic                valid;
    logic                probe;
    logic                read;
    logic                write_a;
    logic                write_b;
    logic                stash;
    logic                search;
    logic [LEVEL_W-1:0]  level;
    logic [PAIR_W-1:0]   pair;
    logic [1:0]          node_valid;
    logic [ROW_BITS-1:0] row_a;
    logic [ROW_BITS-1:0] row_b;
    logic [STASH_W-1:0]  stash_idx;
  } slot_t;

  // ===========================================================================
  // Slot pipeline
  // ===========================================================================
  slot_t [STAGES:1] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q[1] <= '{
          valid: gnt_i,
          probe: op_probe_i,
          read: op_read_i,
          write_a: op_write_a_i,
          write_b: op_write_b_i,
          stash: op_stash_i,
          search: op_search_i,
          level: op_level_i,
          pair: op_pair_i,
          node_valid: op_node_valid_i,
          row_a: op_row_a_i,
          row_b: op_row_b_i,
          stash_idx: op_stash_idx_i
      };
      for (int unsigned stage = 2; stage <= STAGES; stage++) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  // a write reads its data at stage 3
  logic [3:1] stage_writes;

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned stage = 1; stage <= STAGES; stage++) begin
      busy_o = busy_o || slot_q[stage].valid;
    end
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      stage_writes[stage] = slot_q[stage].valid
                         && (slot_q[stage].write_a || slot_q[stage].write_b || slot_q[stage].stash);
    end
  end

  assign write_settling_o = stage_writes[1] || stage_writes[2];
  assign write_pending_o  = write_settling_o || stage_writes[3];

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_ports
    localparam logic [BANK_SEL_W-1:0] BANK_ID = BANK_SEL_W'(unsigned'(bank));
    logic here1;
    logic here2;
    logic here3;
    assign here1               = slot_q[1].valid && (bank_i == BANK_ID);
    assign here2               = slot_q[2].valid && (bank_i == BANK_ID);
    assign here3               = slot_q[3].valid && (bank_i == BANK_ID);
    assign probe_o[bank]       = here1 && slot_q[1].probe;
    assign acc_read_o[bank]    = here3 && slot_q[3].read;
    assign acc_write_a_o[bank] = here3 && slot_q[3].write_a;
    assign acc_write_b_o[bank] = here3 && slot_q[3].write_b;
    assign stash_write_o[bank] = here3 && slot_q[3].stash;

    // the same accesses one cycle ahead, for the banks' table enables
    assign acc_read_next_o[bank]    = here2 && slot_q[2].read;
    assign acc_write_a_next_o[bank] = here2 && slot_q[2].write_a;
    assign acc_write_b_next_o[bank] = here2 && slot_q[2].write_b;
  end

  assign acc_row_a_o = slot_q[3].row_a;
  assign acc_row_b_o = slot_q[3].row_b;
  assign stash_idx_o = slot_q[3].stash_idx;

  // ===========================================================================
  // Captures: buckets and masked key at stage 3, rows at 4, matches at 6
  // ===========================================================================
  logic cap_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= slot_q[4].valid && slot_q[4].read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_q[3].valid && slot_q[3].probe) begin
      root_bucket_a_o <= probe_bucket_a_i[bank_i];
      root_bucket_b_o <= probe_bucket_b_i[bank_i];
      probe_key_o     <= probe_key_i[bank_i];
    end
    if (slot_q[4].valid && (slot_q[4].probe || slot_q[4].read)) begin
      cap_row_o[0]     <= row_a_i[bank_i];
      cap_row_o[1]     <= row_b_i[bank_i];
      cap_search_o     <= slot_q[4].search;
      cap_level_o      <= slot_q[4].level;
      cap_pair_o       <= slot_q[4].pair;
      cap_node_valid_o <= slot_q[4].node_valid;
    end
    if (probe_done_o) begin
      match_o      <= match_i[bank_i];
      found_rule_o <= probe_hit_i[bank_i].rule_id;
    end
  end

  assign cap_valid_o  = cap_valid_q;
  assign probe_done_o = slot_q[STAGES].valid && slot_q[STAGES].probe;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(slots_one_kind, gnt_i |-> $onehot({op_probe_i, op_read_i, op_write_a_i, op_write_b_i,
                                                 op_stash_i}))
  `INV_ASSERT(slots_bank_in_range, busy_o |-> (32'(bank_i) < NUM_BANKS))
  `INV_ASSERT(slots_bank_held, busy_o |-> $stable(bank_i))

endmodule
