// =============================================================================
// relocation_check.sv : installed exact keys keep hitting
// =============================================================================

`include "inv_assert.svh"

// A tracked key is installed when its insert completes OK and stays installed
// until a delete or modify of it is issued. Every lookup of an installed key
// must hit in its bank with its rule ID, whatever the engine moves meanwhile.
// Keys are compared after the bank's mask, which the checker follows from
// the profile commands that complete OK. Simulation tracks up to TRACKERS
// recent inserts. The formal build tracks one key, rule and bank chosen by
// the solver, and states the property as an immediate assertion.
module relocation_check
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS  = NUM_BANKS_DEF,
    parameter  int unsigned TRACKERS   = 8,
    parameter  int unsigned LATENCY    = EXACT_LAT,
    localparam int unsigned BANK_SEL_W = $clog2(NUM_BANKS)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                key_valid_i,
    input inv_key_t                            key_i,
    input inv_bank_hit_t       [NUM_BANKS-1:0] hit_i,
    input logic                                cmd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields of exact and profile commands are used.
    input inv_cmd_t                            cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                cmd_done_i,
    input inv_status_e                         cmd_status_i
);

  // ===========================================================================
  // Bank masks
  // ===========================================================================
  inv_key_t [NUM_BANKS-1:0] mask_q;
  logic                     profile_set;

  assign profile_set = cmd_done_i && (cmd_status_i == ST_OK) && (cmd_i.opcode == CMD_PROFILE_SET)
                    && (32'(cmd_i.bank) < NUM_BANKS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (profile_set) begin
      mask_q[cmd_i.bank[BANK_SEL_W-1:0]] <= profile_mask(cmd_i.profile);
    end
  end

  // ===========================================================================
  // Trackers
  // ===========================================================================
  logic                                 cmd_bank_ok;
  logic     [BANK_SEL_W-1:0]            cmd_bank;
  inv_key_t                             cmd_key;
  logic                                 insert_ok;
  logic                                 remove_issued;

  assign cmd_bank_ok   = 32'(cmd_i.bank) < NUM_BANKS;
  assign cmd_bank      = cmd_i.bank[BANK_SEL_W-1:0];
  assign cmd_key       = cmd_i.key & mask_q[cmd_bank];
  assign insert_ok     = cmd_done_i && (cmd_status_i == ST_OK) && cmd_bank_ok
                      && (cmd_i.opcode == CMD_EXACT_INSERT);
  assign remove_issued = cmd_valid_i && cmd_bank_ok
                      && ((cmd_i.opcode == CMD_EXACT_DELETE) || (cmd_i.opcode == CMD_EXACT_MODIFY));

  logic     [  TRACKERS-1:0]            installed_q;
  inv_key_t [  TRACKERS-1:0]            track_key;
  logic     [  TRACKERS-1:0][RULE_ID_W-1:0] track_rule;
  logic     [  TRACKERS-1:0][BANK_SEL_W-1:0] track_bank;
  logic     [  TRACKERS-1:0]            installs;
  logic     [  TRACKERS-1:0]            removes;
  logic     [  TRACKERS-1:0]            lookup;
  logic     [   LATENCY:1][TRACKERS-1:0] expect_q;

`ifdef FORMAL
  // Key, rule and bank are free constants: undriven wires, which the proof
  // treats as free inputs, sampled in the first cycle and held.
  inv_key_t                  free_key_in;
  logic     [RULE_ID_W-1:0]  free_rule_in;
  logic     [BANK_SEL_W-1:0] free_bank_in;
  logic                      free_first_q = 1'b1;
  inv_key_t                  free_key_q;
  logic     [RULE_ID_W-1:0]  free_rule_q;
  logic     [BANK_SEL_W-1:0] free_bank_q;
  inv_key_t                  free_key;
  logic     [RULE_ID_W-1:0]  free_rule;
  logic     [BANK_SEL_W-1:0] free_bank;

  assign free_key  = free_first_q ? free_key_in : free_key_q;
  assign free_rule = free_first_q ? free_rule_in : free_rule_q;
  assign free_bank = free_first_q ? free_bank_in : free_bank_q;

  always_ff @(posedge clk_i) begin
    free_first_q <= 1'b0;
    free_key_q   <= free_key;
    free_rule_q  <= free_rule;
    free_bank_q  <= free_bank;
  end

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_free
    assign track_key[tracker]  = free_key;
    assign track_rule[tracker] = free_rule;
    assign track_bank[tracker] = free_bank;
    assign installs[tracker]   = insert_ok && (cmd_bank == free_bank)
                              && (cmd_key == free_key) && (cmd_i.rule_id == free_rule);
  end
`else
  inv_key_t [TRACKERS-1:0]                 key_q;
  logic     [TRACKERS-1:0][RULE_ID_W-1:0]  rule_q;
  logic     [TRACKERS-1:0][BANK_SEL_W-1:0] bank_q;
  logic     [TRACKERS-1:0]                 take;
  logic     [TRACKERS-1:0]                 in_flight;
  logic     [$clog2(TRACKERS)-1:0]         next_q;
  longint unsigned                         checked;

  // A free tracker takes the next insert, else the oldest one when none of
  // its lookups is in flight, so that late inserts (stash, kicks) are
  // tracked too.
  always_comb begin
    in_flight = '0;
    for (int unsigned stage = 1; stage <= LATENCY; stage++) begin
      in_flight = in_flight | expect_q[stage];
    end
    take = '0;
    for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
      if (insert_ok && !installed_q[tracker] && (take == '0)) begin
        take[tracker] = 1'b1;
      end
    end
    if (insert_ok && (take == '0) && !in_flight[next_q]) begin
      take[next_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      checked <= 0;
    end else begin
      if (take[next_q]) begin
        next_q <= next_q + 1'b1;
      end
      checked <= checked + longint'($countones(expect_q[LATENCY]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
      if (take[tracker]) begin
        key_q[tracker]  <= cmd_key;
        rule_q[tracker] <= cmd_i.rule_id;
        bank_q[tracker] <= cmd_bank;
      end
    end
  end

  final begin
    $display("relocation_check: %0d lookups of installed keys checked", checked);
  end

  assign track_key  = key_q;
  assign track_rule = rule_q;
  assign track_bank = bank_q;
  assign installs   = take;
`endif

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_track
    assign removes[tracker] = remove_issued && (cmd_bank == track_bank[tracker])
                           && (cmd_key == track_key[tracker]);
    // a tracker handed to a new insert drops the lookup of its old key
    assign lookup[tracker]  = key_valid_i && installed_q[tracker] && !installs[tracker]
                           && ((key_i & mask_q[track_bank[tracker]]) == track_key[tracker]);
  end

  // a lookup in the cycle a delete is issued still sees the rule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installed_q <= '0;
    end else begin
      installed_q <= (installed_q & ~removes) | installs;
    end
  end

  // ===========================================================================
  // Expected hits, one lane per tracker
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[1] <= lookup;
      for (int unsigned stage = 2; stage <= LATENCY; stage++) begin
        expect_q[stage] <= expect_q[stage-1];
      end
    end
  end

  logic [TRACKERS-1:0] hit_ok;

  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_hit
    assign hit_ok[tracker] = hit_i[track_bank[tracker]].hit
                          && (hit_i[track_bank[tracker]].rule_id == track_rule[tracker]);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert ((expect_q[LATENCY] & ~hit_ok) == '0);
    end
  end
`else
  for (genvar tracker = 0; tracker < TRACKERS; tracker++) begin : g_assert
    `INV_ASSERT(relocation_installed_key_hits, expect_q[LATENCY][tracker] |-> hit_ok[tracker])
  end
`endif

endmodule
