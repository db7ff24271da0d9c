// =============================================================================
// tcam_atomic_check.sv : ternary results against the committed rule set
// =============================================================================

`include "inv_assert.svh"

// A shadow rule set changes only at a granted slot, as a whole command. Every
// key must come out as the lookup of the shadow set in the cycle it entered,
// so no key can see half of an update. The formal build checks this with
// immediate assertions and simulation with concurrent ones.
module tcam_atomic_check
  import inv_pkg::*;
#(
    parameter int unsigned  ENTRIES  = 4,
    parameter int unsigned  KEY_BITS = 8,
    parameter int unsigned  LATENCY  = TCAM_LAT,
    localparam int unsigned IDX_W    = clog2_min1(ENTRIES)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         key_valid_i,
    input logic          [KEY_BITS-1:0] key_i,
    input inv_tcam_hit_t                hit_i,
    input logic                         cmd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the fields of a ternary command are modelled.
    input inv_cmd_t                     cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         slot_gnt_i
);

  // ---------------------------------------------------------------------------
  // Shadow rule set
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0]                valid_q;
  logic [ENTRIES-1:0][ KEY_BITS-1:0] value_q;
  logic [ENTRIES-1:0][ KEY_BITS-1:0] mask_q;
  logic [ENTRIES-1:0][   PRIO_W-1:0] prio_q;
  logic [ENTRIES-1:0][RULE_ID_W-1:0] rule_q;

  logic                              commit;
  logic [  IDX_W-1:0]                slot;
  logic [  IDX_W-1:0]                retire;

  assign commit = slot_gnt_i && cmd_valid_i;
  assign slot   = cmd_i.slot[IDX_W-1:0];
  assign retire = cmd_i.retire_slot[IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (commit) begin
      if (cmd_i.opcode == CMD_TCAM_WRITE) begin
        if (cmd_i.retire_en) begin
          valid_q[retire] <= 1'b0;
        end
        valid_q[slot] <= 1'b1;
      end else if (cmd_i.opcode == CMD_TCAM_DELETE) begin
        valid_q[slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit && (cmd_i.opcode == CMD_TCAM_WRITE)) begin
      value_q[slot] <= cmd_i.key[KEY_BITS-1:0];
      mask_q[slot]  <= cmd_i.mask[KEY_BITS-1:0];
      rule_q[slot]  <= cmd_i.rule_id;
    end
    if (commit && ((cmd_i.opcode == CMD_TCAM_WRITE) || (cmd_i.opcode == CMD_TCAM_MODIFY))) begin
      prio_q[slot] <= cmd_i.prio;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup of the shadow set
  // ---------------------------------------------------------------------------
  inv_tcam_hit_t expected;

  always_comb begin
    expected = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (valid_q[entry] && (((key_i ^ value_q[entry]) & mask_q[entry]) == '0)
          && (!expected.hit || (prio_q[entry] > expected.prio))) begin
        expected.hit     = 1'b1;
        expected.slot    = TSLOT_W'(entry);
        expected.rule_id = rule_q[entry];
        expected.prio    = prio_q[entry];
      end
    end
    if (!key_valid_i) begin
      expected = '0;
    end
  end

  inv_tcam_hit_t [LATENCY:1] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else begin
      expected_q[1] <= expected;
      for (int unsigned stage = 2; stage <= LATENCY; stage++) begin
        expected_q[stage] <= expected_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A grant commits a command that can succeed on the shadow set.
  logic commit_legal;

  always_comb begin
    commit_legal = 1'b0;
    if (32'(cmd_i.slot) < ENTRIES) begin
      case (cmd_i.opcode)
        CMD_TCAM_WRITE: begin
          commit_legal = !valid_q[slot]
                      && (!cmd_i.retire_en
                          || ((32'(cmd_i.retire_slot) < ENTRIES) && (retire != slot)));
        end
        CMD_TCAM_MODIFY, CMD_TCAM_DELETE: begin
          commit_legal = valid_q[slot];
        end
        default: begin
          commit_legal = 1'b0;
        end
      endcase
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (hit_i == expected_q[LATENCY]);
      assert (!commit || commit_legal);
    end
  end
`else
  `INV_ASSERT(atomic_result_matches_committed_set, hit_i == expected_q[LATENCY])
  `INV_ASSERT(atomic_commit_legal, commit |-> commit_legal)
`endif

endmodule
