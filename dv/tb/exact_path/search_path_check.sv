// =============================================================================
// search_path_check.sv : kick search hands over only valid paths
// =============================================================================

`include "inv_assert.svh"

// The table is shadowed from the bank write ports. When the search reports a
// path, node 0 is the probed bucket of the path's half and node i of the
// path sits in the other half from node i-1. Every node but the last must
// hold a valid entry in the chosen way whose key hashes to the next node's
// bucket, the last node's way must be free, and no bucket may appear twice
// in one half, because the moves copy before they invalidate and a revisited
// bucket would lose an entry. No search read may be pending or in the slot
// pipeline when the search reports, so the captures that follow belong to
// the moves. A failed search must have walked every pair of levels 0 to 3,
// through its check stage or by skipping a pair of two dead nodes.
module search_path_check
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS),
    localparam int unsigned MAX_MOVES    = 4,
    localparam int unsigned LEVEL_W      = 3,
    localparam int unsigned WAY_W        = $clog2(WAYS)
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // bank writes
    input logic        [  NUM_BANKS-1:0]               write_a_i,
    input logic        [  NUM_BANKS-1:0]               write_b_i,
    input logic        [   ROW_BITS-1:0]               row_a_i,
    input logic        [   ROW_BITS-1:0]               row_b_i,
    input inv_bucket_t                                 wdata_i,
    input logic        [  NUM_BANKS-1:0][        31:0] seed_i,
    // engine and search
    input logic        [ BANK_SEL_W-1:0]               bank_i,
    input logic        [   ROW_BITS-1:0]               root_a_i,
    input logic        [   ROW_BITS-1:0]               root_b_i,
    input logic                                        slot_req_i,
    input logic                                        slots_busy_i,
    input logic                                        done_i,
    input logic                                        found_i,
    input logic        [    LEVEL_W-1:0]               length_i,
    input logic                                        half_i,
    input logic        [    MAX_MOVES:1][ROW_BITS-1:0] bucket_i,
    input logic        [    MAX_MOVES:0][   WAY_W-1:0] way_i,
    // pair walk of the search
    input logic                                        start_i,
    input logic                                        check_valid_i,
    input logic        [    LEVEL_W-1:0]               check_level_i,
    input logic        [2*MAX_MOVES-1:0]               check_pair_i,
    input logic                                        skip_i,
    input logic        [    LEVEL_W-1:0]               issue_level_i,
    input logic        [            5:0]               issue_pair_i
);

  // ===========================================================================
  // Table shadow
  // ===========================================================================
  inv_bucket_t shadow_q[NUM_BANKS][2][ROWS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          shadow_q[bank][0][row] <= '0;
          shadow_q[bank][1][row] <= '0;
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (write_a_i[bank]) begin
          shadow_q[bank][0][row_a_i] <= wdata_i;
        end
        if (write_b_i[bank]) begin
          shadow_q[bank][1][row_b_i] <= wdata_i;
        end
      end
    end
  end

  // ===========================================================================
  // Path check
  // ===========================================================================
  logic             [MAX_MOVES:0][ROW_BITS-1:0] node_bucket;
  logic             [MAX_MOVES:0]               node_half;
  inv_exact_entry_t [MAX_MOVES:0]               node_entry;
  logic                                         path_ok;

  always_comb begin
    node_bucket[0] = half_i ? root_b_i : root_a_i;
    for (int unsigned move = 1; move <= MAX_MOVES; move++) begin
      node_bucket[move] = bucket_i[move];
    end
    for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
      node_half[move]  = half_i ^ move[0];
      node_entry[move] = shadow_q[bank_i][node_half[move]][node_bucket[move]][way_i[move]];
    end
  end

  always_comb begin
    path_ok = (length_i >= LEVEL_W'(1)) && (length_i <= LEVEL_W'(MAX_MOVES));
    for (int unsigned move = 0; move < MAX_MOVES; move++) begin
      logic [     31:0] hash;
      logic [ROW_W-1:0] other;
      hash  = exact_path_model_pkg::model_crc(seed_i[bank_i], node_entry[move].key);
      other = node_half[move+1] ? bucket_b(hash, ROW_BITS) : bucket_a(hash, ROW_BITS);
      if ((move < 32'(length_i))
          && (!node_entry[move].valid || (other != ROW_W'(node_bucket[move+1])))) begin
        path_ok = 1'b0;
      end
    end
    for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
      if ((move == 32'(length_i)) && node_entry[move].valid) begin
        path_ok = 1'b0;
      end
    end
    for (int unsigned left = 0; left <= MAX_MOVES; left++) begin
      for (int unsigned right = left + 2; right <= MAX_MOVES; right += 2) begin
        if ((right <= 32'(length_i)) && (node_bucket[left] == node_bucket[right])) begin
          path_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Any valid path
  // ===========================================================================
  // Walks every path of up to four moves from both probed buckets, so it is
  // evaluated only in the cycle a search reports. A reported path must be
  // among those walked, which keeps the walk itself honest.
  function automatic logic [ROW_BITS-1:0] alternate(input inv_exact_entry_t entry,
                                                    input logic next_half);
    logic [     31:0] hash;
    logic [ROW_W-1:0] other;
    hash  = exact_path_model_pkg::model_crc(seed_i[bank_i], entry.key);
    other = next_half ? bucket_b(hash, ROW_BITS) : bucket_a(hash, ROW_BITS);
    return other[ROW_BITS-1:0];
  endfunction

  function automatic logic any_path();
    logic                                         exists;
    logic             [MAX_MOVES:0][ROW_BITS-1:0] node;
    inv_exact_entry_t                             entry;
    exists = 1'b0;
    for (int unsigned half = 0; half < 2; half++) begin
      node[0] = (half != 0) ? root_b_i : root_a_i;
      for (int unsigned way0 = 0; way0 < WAYS; way0++) begin
        entry = shadow_q[bank_i][half][node[0]][way0];
        if (!entry.valid) continue;
        node[1] = alternate(entry, !half[0]);
        for (int unsigned way1 = 0; way1 < WAYS; way1++) begin
          entry = shadow_q[bank_i][!half[0]][node[1]][way1];
          if (!entry.valid) begin
            exists = 1'b1;
            continue;
          end
          node[2] = alternate(entry, half[0]);
          if (node[2] == node[0]) continue;
          for (int unsigned way2 = 0; way2 < WAYS; way2++) begin
            entry = shadow_q[bank_i][half][node[2]][way2];
            if (!entry.valid) begin
              exists = 1'b1;
              continue;
            end
            node[3] = alternate(entry, !half[0]);
            if (node[3] == node[1]) continue;
            for (int unsigned way3 = 0; way3 < WAYS; way3++) begin
              entry = shadow_q[bank_i][!half[0]][node[3]][way3];
              if (!entry.valid) begin
                exists = 1'b1;
                continue;
              end
              node[4] = alternate(entry, half[0]);
              if ((node[4] == node[0]) || (node[4] == node[2])) continue;
              for (int unsigned way4 = 0; way4 < WAYS; way4++) begin
                if (!shadow_q[bank_i][half][node[4]][way4].valid) begin
                  exists = 1'b1;
                end
              end
            end
          end
        end
      end
    end
    return exists;
  endfunction

  logic path_exists;

  always_comb begin
    path_exists = 1'b0;
    if (done_i) begin
      path_exists = any_path();
    end
  end

  // ===========================================================================
  // Pair walk
  // ===========================================================================
  // Pairs in breadth-first order: the roots, then 4, 16 and 64 pairs. A
  // failed search must have passed every pair through its check stage or
  // skipped it.
  localparam int unsigned PAIRS = 85;

  function automatic int unsigned pair_index(input logic [LEVEL_W-1:0] level,
                                             input logic [2*MAX_MOVES-1:0] pair);
    case (level)
      3'd0: return 0;
      3'd1: return 1 + int'(pair[1:0]);
      3'd2: return 5 + int'(pair[3:0]);
      default: return 21 + int'(pair[5:0]);
    endcase
  endfunction

  logic [PAIRS-1:0] walked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_q <= '0;
    end else if (start_i) begin
      walked_q <= '0;
    end else begin
      if (check_valid_i && (check_level_i <= 3'd3)) begin
        walked_q[pair_index(check_level_i, check_pair_i)] <= 1'b1;
      end
      if (skip_i) begin
        walked_q[pair_index(issue_level_i, {2'b00, issue_pair_i})] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  `INV_ASSERT(search_fail_walked, (done_i && !found_i) |-> (&walked_q))
  `INV_ASSERT(search_path_valid, (done_i && found_i) |-> path_ok)
  `INV_ASSERT(search_fail_no_path, (done_i && !found_i) |-> !path_exists)
  `INV_ASSERT(search_path_walked, (done_i && found_i) |-> path_exists)
  `INV_ASSERT(search_reads_drained, done_i |-> (!slot_req_i && !slots_busy_i))

  // ===========================================================================
  // Checked paths by length
  // ===========================================================================
`ifndef SYNTHESIS
  longint unsigned checked[MAX_MOVES+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned length = 0; length <= MAX_MOVES; length++) begin
        checked[length] <= 0;
      end
    end else if (done_i) begin
      checked[found_i?int'(length_i) : 0] <= checked[found_i?int'(length_i) : 0] + 1;
    end
  end

  final begin
    $display(
        "search_path_check: %0d failed searches, %0d %0d %0d %0d paths of 1 to 4 moves checked",
        checked[0], checked[1], checked[2], checked[3], checked[4]);
  end
`endif

endmodule
