// =============================================================================
// inv_cuckoo_search.sv : breadth-first kick path search
// =============================================================================

`include "inv_assert.svh"

module inv_cuckoo_search
  import inv_pkg::*;
#(
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    localparam int unsigned ROW_BITS     = $clog2(bank_rows(BANK_ENTRIES)),
    localparam int unsigned MAX_MOVES    = 4,
    localparam int unsigned LEVEL_W      = 3,
    localparam int unsigned PAIR_W       = 2 * MAX_MOVES,
    localparam int unsigned WAY_W        = $clog2(WAYS)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // start, with the two full probed buckets on cap_row_i
    input  logic                                                   start_i,
    input  logic        [ROW_BITS-1:0]                             bucket_a_i,
    input  logic        [ROW_BITS-1:0]                             bucket_b_i,
    input  logic        [        31:0]                             seed_i,
    // pair reads, half A and half B in one slot
    output logic                                                   read_want_o,
    output logic        [ROW_BITS-1:0]                             read_row_a_o,
    output logic        [ROW_BITS-1:0]                             read_row_b_o,
    output logic        [ LEVEL_W-1:0]                             read_level_o,
    output logic        [  PAIR_W-1:0]                             read_pair_o,
    output logic        [         1:0]                             read_node_valid_o,
    input  logic                                                   read_issue_i,
    // returned rows, indexed by half
    input  logic                                                   cap_valid_i,
    input  logic        [ LEVEL_W-1:0]                             cap_level_i,
    input  logic        [  PAIR_W-1:0]                             cap_pair_i,
    input  logic        [         1:0]                             cap_node_valid_i,
    input  inv_bucket_t [         1:0]                             cap_row_i,
    // full flags of the children, indexed by the half they sit in
    output logic        [         1:0][    WAYS-1:0][ROW_BITS-1:0] query_row_o,
    input  logic        [         1:0][    WAYS-1:0]               full_i,
    // outcome
    output logic                                                   done_o,
    output logic                                                   found_o,
    output logic        [ LEVEL_W-1:0]                             path_len_o,
    output logic                                                   path_half_o,
    output logic        [ MAX_MOVES:1][ROW_BITS-1:0]               path_bucket_o,
    output logic        [ MAX_MOVES:0][   WAY_W-1:0]               path_way_o
);

  // A node is named by its tree (t, the half of its root bucket) and the
  // ways taken on the way down, two bits per level. Nodes (0, p) and (1, p)
  // of one level always sit in opposite halves, so they are read together as
  // pair p. Node t of level L sits in half t ^ L[0].
  localparam int unsigned L1_PAIRS = 4;
  localparam int unsigned L2_PAIRS = 16;
  localparam int unsigned L3_PAIRS = 64;
  localparam int unsigned ISSUE_W = 6;
  localparam int unsigned COUNT_W = 4;

  // a read of the found bucket, for its free way, is tagged with level 0
  localparam logic [LEVEL_W-1:0] FETCH_LEVEL = '0;

  typedef struct packed {
    logic                valid;
    logic [ROW_BITS-1:0] bucket;
  } node_t;

  // ===========================================================================
  // Search state
  // ===========================================================================
  logic                               active_q;
  logic  [ LEVEL_W-1:0]               issue_level_q;
  logic  [ ISSUE_W-1:0]               issue_pair_q;
  logic                               issued_all_q;
  logic  [ COUNT_W-1:0]               outstanding_q;
  logic                               found_q;
  logic  [ LEVEL_W-1:0]               found_level_q;
  logic                               found_half_q;
  logic  [  PAIR_W-1:0]               found_pair_q;
  logic  [ROW_BITS-1:0]               found_bucket_q;
  logic  [   WAY_W-1:0]               found_way_q;
  logic                               fetch_want_q;
  logic                               fetch_wait_q;
  logic                               fetch_back_q;
  logic                               done_q;

  // node lists of levels 1 to 3, cleared at start; level 4 is never read
  node_t [         1:0][L1_PAIRS-1:0] l1_q;
  node_t [         1:0][L2_PAIRS-1:0] l2_q;
  node_t [         1:0][L3_PAIRS-1:0] l3_q;

  // pairs of levels 0 to 2 whose children are in the lists
  logic                               root_done_q;
  logic  [L1_PAIRS-1:0]               l1_done_q;
  logic  [L2_PAIRS-1:0]               l2_done_q;

  // ===========================================================================
  // Pair reads in breadth-first order
  // ===========================================================================
  node_t [         1:0]               issue_node;
  logic                               issue_ready;
  logic                               issue_skip;
  logic                               pair_want;
  logic                               issue_step;
  logic                               level_last;

  always_comb begin
    issue_node  = '0;
    issue_ready = 1'b0;
    level_last  = 1'b0;
    case (issue_level_q)
      3'd1: begin
        issue_node[0] = l1_q[0][issue_pair_q[1:0]];
        issue_node[1] = l1_q[1][issue_pair_q[1:0]];
        issue_ready   = root_done_q;
        level_last    = (issue_pair_q == ISSUE_W'(L1_PAIRS - 1));
      end
      3'd2: begin
        issue_node[0] = l2_q[0][issue_pair_q[3:0]];
        issue_node[1] = l2_q[1][issue_pair_q[3:0]];
        issue_ready   = l1_done_q[issue_pair_q[3:2]];
        level_last    = (issue_pair_q == ISSUE_W'(L2_PAIRS - 1));
      end
      3'd3: begin
        issue_node[0] = l3_q[0][issue_pair_q];
        issue_node[1] = l3_q[1][issue_pair_q];
        issue_ready   = l2_done_q[issue_pair_q[5:2]];
        level_last    = (issue_pair_q == ISSUE_W'(L3_PAIRS - 1));
      end
      default: ;
    endcase
  end

  // a pair of two dead nodes is passed over without a read
  assign issue_skip = active_q && !found_q && !issued_all_q && issue_ready
                   && !issue_node[0].valid && !issue_node[1].valid;
  assign pair_want = active_q && !found_q && !issued_all_q && issue_ready && !issue_skip;
  assign issue_step = issue_skip || (pair_want && read_issue_i);

  // node t of an odd level sits in half B
  always_comb begin
    read_want_o       = pair_want || fetch_want_q;
    read_level_o      = issue_level_q;
    read_pair_o       = PAIR_W'(issue_pair_q);
    read_node_valid_o = {issue_node[1].valid, issue_node[0].valid};
    read_row_a_o      = issue_level_q[0] ? issue_node[1].bucket : issue_node[0].bucket;
    read_row_b_o      = issue_level_q[0] ? issue_node[0].bucket : issue_node[1].bucket;
    if (fetch_want_q) begin
      read_level_o      = FETCH_LEVEL;
      read_pair_o       = found_pair_q;
      read_node_valid_o = '0;
      read_row_a_o      = found_bucket_q;
      read_row_b_o      = found_bucket_q;
    end
  end

  // ===========================================================================
  // Rehash, both rows of a pair in each cycle
  // ===========================================================================
  logic                                proc;
  logic [LEVEL_W-1:0]                  proc_level;
  logic [ PAIR_W-1:0]                  proc_pair;
  logic [        1:0]                  proc_node_valid;
  logic                                fetch_back;

  logic                                hash1_valid_q;
  logic [LEVEL_W-1:0]                  hash1_level_q;
  logic [ PAIR_W-1:0]                  hash1_pair_q;
  logic [        1:0]                  hash1_row_valid_q;
  logic [        1:0][WAYS-1:0]        hash1_entry_valid_q;
  logic [        1:0][WAYS-1:0][ 31:0] hash1_crc_q;
  logic [        1:0][WAYS-1:0][ 31:0] hash1_crc_lo_q;

  logic                                hash2_valid_q;
  logic [LEVEL_W-1:0]                  hash2_level_q;
  logic [ PAIR_W-1:0]                  hash2_pair_q;
  logic [        1:0]                  hash2_row_valid_q;
  logic [        1:0][WAYS-1:0]        hash2_entry_valid_q;
  logic [        1:0][WAYS-1:0][ 31:0] hash2_crc_q;

  // Captures that arrive after a find are reads issued before it and are
  // dropped. The probe rows are rehashed at start as the pair of level 0.
  assign fetch_back      = cap_valid_i && (cap_level_i == FETCH_LEVEL);
  assign proc            = start_i || (cap_valid_i && !fetch_back && active_q && !found_q);
  assign proc_level      = start_i ? '0 : cap_level_i;
  assign proc_pair       = start_i ? '0 : cap_pair_i;
  assign proc_node_valid = start_i ? 2'b11 : cap_node_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash1_valid_q <= 1'b0;
      hash2_valid_q <= 1'b0;
    end else begin
      hash1_valid_q <= proc;
      hash2_valid_q <= hash1_valid_q;
    end
  end

  // rows are kept by half, so node t's row is row t ^ L[0]
  always_ff @(posedge clk_i) begin
    hash1_level_q        <= proc_level;
    hash1_pair_q         <= proc_pair;
    hash1_row_valid_q[0] <= proc_level[0] ? proc_node_valid[1] : proc_node_valid[0];
    hash1_row_valid_q[1] <= proc_level[0] ? proc_node_valid[0] : proc_node_valid[1];
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        hash1_entry_valid_q[half][way] <= cap_row_i[half][way].valid;
        hash1_crc_q[half][way]    <= crc32c_key_upper(seed_i, cap_row_i[half][way].key[KEY_W-1:CRC_LOW_W]);
        hash1_crc_lo_q[half][way] <= crc32c_key_lower(cap_row_i[half][way].key[CRC_LOW_W-1:0]);
      end
    end
    hash2_level_q       <= hash1_level_q;
    hash2_pair_q        <= hash1_pair_q;
    hash2_row_valid_q   <= hash1_row_valid_q;
    hash2_entry_valid_q <= hash1_entry_valid_q;
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        hash2_crc_q[half][way] <= hash1_crc_q[half][way] ^ hash1_crc_lo_q[half][way];
      end
    end
  end

  // ===========================================================================
  // Children: alternate buckets, rejected where the path revisits a bucket
  // ===========================================================================
  // The children of a half-A row sit in half B and the other way round. A
  // child's same-half ancestors are two and four levels up.
  logic  [1:0][ROW_BITS-1:0]            root_bucket;
  logic  [1:0][ROW_BITS-1:0]            grand_bucket;
  logic                                 grand_check;
  logic                                 root_check;
  node_t [1:0][    WAYS-1:0]            child;
  // bits above the row index stay zero by the bucket mask
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [1:0][    WAYS-1:0][ROW_W-1:0] alt_bucket;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [1:0]                          half_tree;

  assign root_bucket[0] = bucket_a_i;
  assign root_bucket[1] = bucket_b_i;
  assign half_tree[0]   = hash2_level_q[0];
  assign half_tree[1]   = !hash2_level_q[0];

  always_comb begin
    grand_check = 1'b0;
    root_check  = 1'b0;
    for (int unsigned half = 0; half < 2; half++) begin
      grand_bucket[half] = root_bucket[half_tree[half]];
    end
    case (hash2_level_q)
      3'd1: begin
        grand_check = 1'b1;
      end
      3'd2: begin
        grand_check = 1'b1;
        for (int unsigned half = 0; half < 2; half++) begin
          grand_bucket[half] = l1_q[half_tree[half]][hash2_pair_q[3:2]].bucket;
        end
      end
      3'd3: begin
        grand_check = 1'b1;
        root_check  = 1'b1;
        for (int unsigned half = 0; half < 2; half++) begin
          grand_bucket[half] = l2_q[half_tree[half]][hash2_pair_q[5:2]].bucket;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      alt_bucket[0][way] = bucket_b(hash2_crc_q[0][way], ROW_BITS);
      alt_bucket[1][way] = bucket_a(hash2_crc_q[1][way], ROW_BITS);
      for (int unsigned half = 0; half < 2; half++) begin
        child[half][way].bucket = alt_bucket[half][way][ROW_BITS-1:0];
        child[half][way].valid  = hash2_row_valid_q[half] && hash2_entry_valid_q[half][way]
            && !(grand_check && (child[half][way].bucket == grand_bucket[half]))
            && !(root_check && (child[half][way].bucket == root_bucket[half_tree[half]]));
      end
    end
  end

  // lists of levels 1 to 3, by tree
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_q        <= '0;
      l2_q        <= '0;
      l3_q        <= '0;
      root_done_q <= 1'b0;
      l1_done_q   <= '0;
      l2_done_q   <= '0;
    end else if (start_i) begin
      l1_q        <= '0;
      l2_q        <= '0;
      l3_q        <= '0;
      root_done_q <= 1'b0;
      l1_done_q   <= '0;
      l2_done_q   <= '0;
    end else begin
      if (hash2_valid_q) begin
        for (int unsigned half = 0; half < 2; half++) begin
          for (int unsigned way = 0; way < WAYS; way++) begin
            case (hash2_level_q)
              3'd0: l1_q[half_tree[half]][way] <= child[half][way];
              3'd1: l2_q[half_tree[half]][{hash2_pair_q[1:0], 2'(way)}] <= child[half][way];
              3'd2: l3_q[half_tree[half]][{hash2_pair_q[3:0], 2'(way)}] <= child[half][way];
              default: ;
            endcase
          end
        end
        case (hash2_level_q)
          3'd0: root_done_q <= 1'b1;
          3'd1: l1_done_q[hash2_pair_q[1:0]] <= 1'b1;
          3'd2: l2_done_q[hash2_pair_q[3:0]] <= 1'b1;
          default: ;
        endcase
      end
      // skipped pairs have no children to wait for
      if (issue_skip && (issue_level_q == 3'd1)) begin
        l1_done_q[issue_pair_q[1:0]] <= 1'b1;
      end
      if (issue_skip && (issue_level_q == 3'd2)) begin
        l2_done_q[issue_pair_q[3:0]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Free check of the children against the full flags
  // ===========================================================================
  logic                           check_valid_q;
  logic  [ LEVEL_W-1:0]           check_level_q;
  // a parent is on level 3 at most, so its pair has six bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  PAIR_W-1:0]           check_pair_q;
  /* verilator lint_on UNUSEDSIGNAL */
  node_t [         1:0][WAYS-1:0] check_child_q;
  logic  [         1:0][WAYS-1:0] child_free;
  logic                           check_hit;
  logic  [   WAY_W-1:0]           check_way;
  logic                           check_tree;
  logic  [ROW_BITS-1:0]           check_bucket;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= hash2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    check_level_q <= hash2_level_q;
    check_pair_q  <= hash2_pair_q;
    check_child_q <= child;
  end

  // children of the half-A row are looked up in half B
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      query_row_o[0][way] = check_child_q[1][way].bucket;
      query_row_o[1][way] = check_child_q[0][way].bucket;
      child_free[0][way]  = check_child_q[0][way].valid && !full_i[1][way];
      child_free[1][way]  = check_child_q[1][way].valid && !full_i[0][way];
    end
  end

  // first free child in breadth-first order: by way, then tree 0 before 1
  always_comb begin
    logic tree_half;
    check_hit    = 1'b0;
    check_way    = '0;
    check_tree   = 1'b0;
    check_bucket = '0;
    for (int unsigned way = WAYS; way > 0; way--) begin
      for (int unsigned tree = 2; tree > 0; tree--) begin
        tree_half = 1'((tree - 1) ^ 32'(check_level_q[0]));
        if (child_free[tree_half][way-1]) begin
          check_hit    = 1'b1;
          check_way    = WAY_W'(way - 1);
          check_tree   = 1'((tree - 1));
          check_bucket = check_child_q[tree_half][way-1].bucket;
        end
      end
    end
  end

  // ===========================================================================
  // Search control
  // ===========================================================================
  logic drained;

  assign drained = (outstanding_q == '0) && !hash1_valid_q && !hash2_valid_q && !check_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      issue_level_q  <= '0;
      issue_pair_q   <= '0;
      issued_all_q   <= 1'b0;
      outstanding_q  <= '0;
      found_q        <= 1'b0;
      found_level_q  <= '0;
      found_half_q   <= 1'b0;
      found_pair_q   <= '0;
      found_bucket_q <= '0;
      found_way_q    <= '0;
      fetch_want_q   <= 1'b0;
      fetch_wait_q   <= 1'b0;
      fetch_back_q   <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      done_q       <= 1'b0;
      fetch_back_q <= 1'b0;

      if (start_i) begin
        active_q      <= 1'b1;
        issue_level_q <= 3'd1;
        issue_pair_q  <= '0;
        issued_all_q  <= 1'b0;
        outstanding_q <= '0;
        found_q       <= 1'b0;
        fetch_want_q  <= 1'b0;
        fetch_wait_q  <= 1'b0;
      end else begin
        outstanding_q <= outstanding_q + COUNT_W'(read_issue_i) - COUNT_W'(cap_valid_i);

        if (issue_step) begin
          issue_pair_q <= issue_pair_q + 1'b1;
          if (level_last) begin
            issue_pair_q  <= '0;
            issue_level_q <= issue_level_q + 1'b1;
            issued_all_q  <= (issue_level_q == 3'd3);
          end
        end

        if (check_valid_q && check_hit && active_q && !found_q) begin
          found_q        <= 1'b1;
          found_level_q  <= check_level_q + 1'b1;
          found_half_q   <= check_tree;
          found_pair_q   <= {check_pair_q[PAIR_W-3:0], check_way};
          found_bucket_q <= check_bucket;
          fetch_want_q   <= 1'b1;
        end

        if (fetch_want_q && read_issue_i) begin
          fetch_want_q <= 1'b0;
          fetch_wait_q <= 1'b1;
        end

        // the found bucket's row, held two more cycles so that its slot leaves
        // the slot pipeline before the handover
        if (fetch_wait_q && fetch_back) begin
          fetch_wait_q <= 1'b0;
          fetch_back_q <= 1'b1;
          found_way_q  <= bucket_free_way(cap_row_i[found_half_q^found_level_q[0]]);
        end
        if (fetch_back_q) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end

        if (active_q && !found_q && issued_all_q && drained) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end
      end
    end
  end

  assign done_o  = done_q;
  assign found_o = found_q;

  // ===========================================================================
  // Path of the find
  // ===========================================================================
  always_comb begin
    path_bucket_o = '0;
    path_way_o    = '0;
    path_bucket_o[found_level_q] = found_bucket_q;
    path_way_o[found_level_q]    = found_way_q;
    case (found_level_q)
      3'd1: begin
        path_way_o[0] = found_pair_q[1:0];
      end
      3'd2: begin
        path_bucket_o[1] = l1_q[found_half_q][found_pair_q[3:2]].bucket;
        path_way_o[0]    = found_pair_q[3:2];
        path_way_o[1]    = found_pair_q[1:0];
      end
      3'd3: begin
        path_bucket_o[1] = l1_q[found_half_q][found_pair_q[5:4]].bucket;
        path_bucket_o[2] = l2_q[found_half_q][found_pair_q[5:2]].bucket;
        path_way_o[0]    = found_pair_q[5:4];
        path_way_o[1]    = found_pair_q[3:2];
        path_way_o[2]    = found_pair_q[1:0];
      end
      3'd4: begin
        path_bucket_o[1] = l1_q[found_half_q][found_pair_q[7:6]].bucket;
        path_bucket_o[2] = l2_q[found_half_q][found_pair_q[7:4]].bucket;
        path_bucket_o[3] = l3_q[found_half_q][found_pair_q[7:2]].bucket;
        path_way_o[0]    = found_pair_q[7:6];
        path_way_o[1]    = found_pair_q[5:4];
        path_way_o[2]    = found_pair_q[3:2];
        path_way_o[3]    = found_pair_q[1:0];
      end
      default: ;
    endcase
  end

  assign path_len_o  = found_level_q;
  assign path_half_o = found_half_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(search_rows_fit, ROW_BITS <= ROW_W)

  `INV_ASSERT_NEVER(search_start_while_active, start_i && active_q)
  `INV_ASSERT_NEVER(search_start_with_rows_in_flight, start_i && !drained)
  `INV_ASSERT(search_issue_wanted, read_issue_i |-> read_want_o)
  `INV_ASSERT_NEVER(search_outstanding_wraps, (outstanding_q == '1) && read_issue_i)
  `INV_ASSERT_NEVER(search_capture_unasked, (outstanding_q == '0) && cap_valid_i)
  `INV_ASSERT(search_fetch_last, fetch_back |-> (fetch_wait_q && (outstanding_q == COUNT_W'(1'b1))))
  `INV_ASSERT(search_found_free, (done_o && found_o) |-> (path_len_o != '0))
  `INV_ASSERT(search_fetch_has_room, (fetch_wait_q && fetch_back) |-> !bucket_full(
                                     cap_row_i[found_half_q^found_level_q[0]]))

endmodule
