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
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // start, with the two full probed buckets on cap_row_i
    input  logic                                     start_i,
    input  logic        [ROW_BITS-1:0]               bucket_a_i,
    input  logic        [ROW_BITS-1:0]               bucket_b_i,
    input  logic        [        31:0]               seed_i,
    // pair reads, half A and half B in one slot
    output logic                                     read_want_o,
    output logic        [ROW_BITS-1:0]               read_row_a_o,
    output logic        [ROW_BITS-1:0]               read_row_b_o,
    output logic        [ LEVEL_W-1:0]               read_level_o,
    output logic        [  PAIR_W-1:0]               read_pair_o,
    output logic        [         1:0]               read_node_valid_o,
    input  logic                                     read_issue_i,
    // returned rows, indexed by half
    input  logic                                     cap_valid_i,
    input  logic        [ LEVEL_W-1:0]               cap_level_i,
    input  logic        [  PAIR_W-1:0]               cap_pair_i,
    input  logic        [         1:0]               cap_node_valid_i,
    input  logic        [         1:0][ROW_BITS-1:0] cap_bucket_i,
    input  inv_bucket_t [         1:0]               cap_row_i,
    // outcome
    output logic                                     done_o,
    output logic                                     found_o,
    output logic        [ LEVEL_W-1:0]               path_len_o,
    output logic                                     path_half_o,
    output logic        [ MAX_MOVES:1][ROW_BITS-1:0] path_bucket_o,
    output logic        [ MAX_MOVES:0][   WAY_W-1:0] path_way_o
);

  // A node is named by its first bucket's half (h) and the ways taken on the
  // way down, two bits per level. Nodes (0, p) and (1, p) of one level always
  // sit in opposite halves, so they are read together as pair p.
  localparam int unsigned NODE_W = ROW_BITS + 1;
  localparam int unsigned L1_NODES = 4;
  localparam int unsigned L2_NODES = 16;
  localparam int unsigned L3_NODES = 64;
  localparam int unsigned L4_W = 2 * WAYS * NODE_W;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned HASH_PAIR_W = PAIR_W - 2;

  typedef struct packed {
    logic                valid;
    logic [ROW_BITS-1:0] bucket;
  } node_t;

  function automatic logic row_full(input inv_bucket_t row);
    logic full;
    full = 1'b1;
    for (int unsigned way = 0; way < WAYS; way++) begin
      full = full && row[way].valid;
    end
    return full;
  endfunction

  function automatic logic [WAY_W-1:0] first_free(input inv_bucket_t row);
    logic [WAY_W-1:0] free_way;
    free_way = '0;
    for (int unsigned way = WAYS; way > 0; way--) begin
      if (!row[way-1].valid) begin
        free_way = WAY_W'(way - 1);
      end
    end
    return free_way;
  endfunction

  // ===========================================================================
  // Level control
  // ===========================================================================
  logic                 active_q;
  logic  [ LEVEL_W-1:0] level_q;
  logic  [    PAIR_W:0] issue_pair_q;
  logic  [ COUNT_W-1:0] outstanding_q;
  logic                 fetched_q;
  logic                 found_q;
  logic  [ LEVEL_W-1:0] found_level_q;
  logic                 found_half_q;
  logic  [  PAIR_W-1:0] found_pair_q;
  logic  [   WAY_W-1:0] found_way_q;
  logic  [ROW_BITS-1:0] found_bucket_q;

  logic  [    PAIR_W:0] level_pairs;
  logic                 issue_left;
  logic  [  PAIR_W-1:0] issue_pair;
  node_t [         1:0] issue_node;
  logic                 issue_skip;
  logic                 l4_fetch;
  logic                 level_end;

  assign level_pairs = (PAIR_W + 1)'(1'b1) << {level_q, 1'b0};
  assign issue_left  = issue_pair_q < level_pairs;
  assign issue_pair  = issue_pair_q[PAIR_W-1:0];

  // node lists of levels 1 to 3 in flops, level 4 in a small RAM
  node_t [     1:0][L1_NODES-1:0] l1_q;
  node_t [     1:0][L2_NODES-1:0] l2_q;
  node_t [     1:0][L3_NODES-1:0] l3_q;
  logic  [L4_W-1:0]               l4_rdata;
  typedef node_t [1:0][WAYS-1:0] l4_group_t;
  l4_group_t l4_group;

  assign l4_group = l4_group_t'(l4_rdata);

  // Pairs skipped as wholly invalid leave their children unwritten, so every
  // list entry also carries a written-in-this-search flag.
  logic [         1:0][L2_NODES-1:0] l2_live_q;
  logic [         1:0][L3_NODES-1:0] l3_live_q;
  logic [L3_NODES-1:0]               l4_live_q;

  always_comb begin
    issue_node = '0;
    case (level_q)
      3'd1: begin
        issue_node[0] = l1_q[0][issue_pair[1:0]];
        issue_node[1] = l1_q[1][issue_pair[1:0]];
      end
      3'd2: begin
        issue_node[0]       = l2_q[0][issue_pair[3:0]];
        issue_node[1]       = l2_q[1][issue_pair[3:0]];
        issue_node[0].valid = issue_node[0].valid && l2_live_q[0][issue_pair[3:0]];
        issue_node[1].valid = issue_node[1].valid && l2_live_q[1][issue_pair[3:0]];
      end
      3'd3: begin
        issue_node[0]       = l3_q[0][issue_pair[5:0]];
        issue_node[1]       = l3_q[1][issue_pair[5:0]];
        issue_node[0].valid = issue_node[0].valid && l3_live_q[0][issue_pair[5:0]];
        issue_node[1].valid = issue_node[1].valid && l3_live_q[1][issue_pair[5:0]];
      end
      3'd4: begin
        issue_node[0]       = l4_group[0][issue_pair[1:0]];
        issue_node[1]       = l4_group[1][issue_pair[1:0]];
        issue_node[0].valid = issue_node[0].valid && l4_live_q[issue_pair[7:2]];
        issue_node[1].valid = issue_node[1].valid && l4_live_q[issue_pair[7:2]];
      end
      default: ;
    endcase
  end

  // level-4 groups of four pairs are fetched from the RAM one at a time
  logic issue_ready;

  assign l4_fetch    = active_q && !found_q && issue_left && (level_q == 3'd4)
                    && (issue_pair[1:0] == 2'd0) && !fetched_q;
  assign issue_ready = active_q && !found_q && issue_left && (level_q != 3'd0) && !l4_fetch;
  assign issue_skip = issue_ready && !issue_node[0].valid && !issue_node[1].valid;
  assign level_end = active_q && (outstanding_q == '0) && (found_q || !issue_left);

  // node h of an odd level sits in half !h
  assign read_want_o = issue_ready && !issue_skip;
  assign read_row_a_o = level_q[0] ? issue_node[1].bucket : issue_node[0].bucket;
  assign read_row_b_o = level_q[0] ? issue_node[0].bucket : issue_node[1].bucket;
  assign read_level_o = level_q;
  assign read_pair_o = issue_pair;
  assign read_node_valid_o = {issue_node[1].valid, issue_node[0].valid};

  // ===========================================================================
  // Free-way check of returned pairs
  // ===========================================================================
  logic                   proc0;
  logic [    LEVEL_W-1:0] proc0_level;
  logic [     PAIR_W-1:0] proc0_pair;
  logic [            1:0] proc0_valid;
  logic [            1:0] node_free;
  logic                   proc1_q;
  logic [    LEVEL_W-1:0] proc1_level_q;
  logic [HASH_PAIR_W-1:0] proc1_pair_q;
  logic                   proc1_valid_q;

  assign proc0       = start_i || (cap_valid_i && active_q);
  assign proc0_level = start_i ? '0 : cap_level_i;
  assign proc0_pair  = start_i ? '0 : cap_pair_i;
  assign proc0_valid = start_i ? 2'b11 : cap_node_valid_i;

  for (genvar node = 0; node < 2; node++) begin : g_free
    assign node_free[node] = proc0_valid[node] && !row_full(cap_row_i[node^int'(proc0_level[0])]);
  end

  // ===========================================================================
  // Rehash, four lanes, one row a cycle
  // ===========================================================================
  logic                                 hash_in_valid;
  logic                                 hash_in_half;
  logic        [    LEVEL_W-1:0]        hash_in_level;
  logic        [HASH_PAIR_W-1:0]        hash_in_pair;
  logic                                 hash_in_node_valid;
  inv_bucket_t                          hash_in_row;

  logic                                 hash1_valid_q;
  logic                                 hash1_half_q;
  logic        [    LEVEL_W-1:0]        hash1_level_q;
  logic        [HASH_PAIR_W-1:0]        hash1_pair_q;
  logic                                 hash1_node_valid_q;
  logic        [       WAYS-1:0]        hash1_entry_valid_q;
  logic        [       WAYS-1:0][ 31:0] hash1_crc_q;
  logic        [       WAYS-1:0][127:0] hash1_key_lo_q;

  logic                                 hash2_valid_q;
  logic                                 hash2_half_q;
  logic        [    LEVEL_W-1:0]        hash2_level_q;
  logic        [HASH_PAIR_W-1:0]        hash2_pair_q;
  logic                                 hash2_node_valid_q;
  logic        [       WAYS-1:0]        hash2_entry_valid_q;
  logic        [       WAYS-1:0][ 31:0] hash2_crc_q;

  // level 4 has no children, half 0 first, half 1 in the next cycle
  always_comb begin
    hash_in_valid      = 1'b0;
    hash_in_half       = 1'b0;
    hash_in_level      = proc0_level;
    hash_in_pair       = proc0_pair[HASH_PAIR_W-1:0];
    hash_in_node_valid = proc0_valid[0];
    if (proc0 && (proc0_level != 3'd4)) begin
      hash_in_valid = 1'b1;
    end else if (proc1_q) begin
      hash_in_valid      = 1'b1;
      hash_in_half       = 1'b1;
      hash_in_level      = proc1_level_q;
      hash_in_pair       = proc1_pair_q;
      hash_in_node_valid = proc1_valid_q;
    end
    hash_in_row = cap_row_i[hash_in_half^hash_in_level[0]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc1_q       <= 1'b0;
      hash1_valid_q <= 1'b0;
      hash2_valid_q <= 1'b0;
    end else begin
      proc1_q       <= proc0 && (proc0_level != 3'd4);
      hash1_valid_q <= hash_in_valid;
      hash2_valid_q <= hash1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    proc1_level_q      <= proc0_level;
    proc1_pair_q       <= proc0_pair[HASH_PAIR_W-1:0];
    proc1_valid_q      <= proc0_valid[1];
    hash1_half_q       <= hash_in_half;
    hash1_level_q      <= hash_in_level;
    hash1_pair_q       <= hash_in_pair;
    hash1_node_valid_q <= hash_in_node_valid;
    for (int unsigned way = 0; way < WAYS; way++) begin
      hash1_entry_valid_q[way] <= hash_in_row[way].valid;
      hash1_crc_q[way]         <= crc32c_128_tree(seed_i, hash_in_row[way].key[KEY_W-1:128]);
      hash1_key_lo_q[way]      <= hash_in_row[way].key[127:0];
    end
    hash2_half_q        <= hash1_half_q;
    hash2_level_q       <= hash1_level_q;
    hash2_pair_q        <= hash1_pair_q;
    hash2_node_valid_q  <= hash1_node_valid_q;
    hash2_entry_valid_q <= hash1_entry_valid_q;
    for (int unsigned way = 0; way < WAYS; way++) begin
      hash2_crc_q[way] <= crc32c_128_tree(hash1_crc_q[way], hash1_key_lo_q[way]);
    end
  end

  // ===========================================================================
  // Children: alternate buckets, rejected where the path revisits a bucket
  // ===========================================================================
  // A child sits in the half opposite to its parent. Its same-half ancestors
  // are two and four levels up.
  logic                               child_in_b;
  logic  [         1:0][ROW_BITS-1:0] root_bucket;
  logic  [ROW_BITS-1:0]               grand_bucket;
  logic                               grand_check;
  logic                               root_check;
  node_t [    WAYS-1:0]               child;
  // bits above the row index stay zero by the bucket mask
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [    WAYS-1:0][   ROW_W-1:0] alt_a;
  logic  [    WAYS-1:0][   ROW_W-1:0] alt_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign child_in_b     = !(hash2_half_q ^ hash2_level_q[0]);
  assign root_bucket[0] = bucket_a_i;
  assign root_bucket[1] = bucket_b_i;

  always_comb begin
    grand_bucket = root_bucket[hash2_half_q];
    grand_check  = 1'b0;
    root_check   = 1'b0;
    case (hash2_level_q)
      3'd1: begin
        grand_check = 1'b1;
      end
      3'd2: begin
        grand_bucket = l1_q[hash2_half_q][hash2_pair_q[3:2]].bucket;
        grand_check  = 1'b1;
      end
      3'd3: begin
        grand_bucket = l2_q[hash2_half_q][hash2_pair_q[5:2]].bucket;
        grand_check  = 1'b1;
        root_check   = 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      alt_a[way] = bucket_a(hash2_crc_q[way], ROW_BITS);
      alt_b[way] = bucket_b(hash2_crc_q[way], ROW_BITS);
      child[way].bucket = child_in_b ? alt_b[way][ROW_BITS-1:0] : alt_a[way][ROW_BITS-1:0];
      child[way].valid  = hash2_node_valid_q && hash2_entry_valid_q[way]
                       && !(grand_check && (child[way].bucket == grand_bucket))
                       && !(root_check && (child[way].bucket == root_bucket[hash2_half_q]));
    end
  end

  // level-3 children of half 0 wait a cycle for half 1, one RAM row per pair
  node_t [WAYS-1:0]           l4_half0_q;
  logic                       l4_write;
  logic                       l4_req;
  logic  [     5:0]           l4_addr;
  node_t [     1:0][WAYS-1:0] l4_wgroup;

  assign l4_write     = hash2_valid_q && (hash2_level_q == 3'd3) && hash2_half_q;
  assign l4_req       = l4_write || l4_fetch;
  assign l4_addr      = l4_write ? hash2_pair_q[5:0] : issue_pair[7:2];
  assign l4_wgroup[0] = l4_half0_q;
  assign l4_wgroup[1] = child;

  always_ff @(posedge clk_i) begin
    if (hash2_valid_q) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        case (hash2_level_q)
          3'd0: l1_q[hash2_half_q][way] <= child[way];
          3'd1: l2_q[hash2_half_q][{hash2_pair_q[1:0], 2'(way)}] <= child[way];
          3'd2: l3_q[hash2_half_q][{hash2_pair_q[3:0], 2'(way)}] <= child[way];
          default: ;
        endcase
      end
      if ((hash2_level_q == 3'd3) && !hash2_half_q) begin
        l4_half0_q <= child;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_live_q <= '0;
      l3_live_q <= '0;
      l4_live_q <= '0;
    end else if (start_i) begin
      l2_live_q <= '0;
      l3_live_q <= '0;
      l4_live_q <= '0;
    end else if (hash2_valid_q) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (hash2_level_q == 3'd1) begin
          l2_live_q[hash2_half_q][{hash2_pair_q[1:0], 2'(way)}] <= 1'b1;
        end
        if (hash2_level_q == 3'd2) begin
          l3_live_q[hash2_half_q][{hash2_pair_q[3:0], 2'(way)}] <= 1'b1;
        end
      end
      if (l4_write) begin
        l4_live_q[hash2_pair_q[5:0]] <= 1'b1;
      end
    end
  end

  inv_ram_sp #(
      .DEPTH(L3_NODES),
      .WIDTH(L4_W)
  ) u_level4 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (l4_req),
      .we_i   (l4_write),
      .addr_i (l4_addr),
      .wdata_i(L4_W'(l4_wgroup)),
      .rdata_o(l4_rdata)
  );

  // ===========================================================================
  // Search state
  // ===========================================================================
  logic pair_done;
  logic done_q;

  // a pair is finished when its half-1 row is rehashed, or at once on level 4
  assign pair_done = (hash2_valid_q && hash2_half_q) || (proc0 && (proc0_level == 3'd4));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      level_q        <= '0;
      issue_pair_q   <= '0;
      outstanding_q  <= '0;
      fetched_q      <= 1'b0;
      found_q        <= 1'b0;
      found_level_q  <= '0;
      found_half_q   <= 1'b0;
      found_pair_q   <= '0;
      found_way_q    <= '0;
      found_bucket_q <= '0;
      done_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;

      if (start_i) begin
        active_q      <= 1'b1;
        level_q       <= '0;
        issue_pair_q  <= (PAIR_W + 1)'(1'b1);
        outstanding_q <= COUNT_W'(1'b1);
        fetched_q     <= 1'b0;
        found_q       <= 1'b0;
      end else begin
        outstanding_q <= outstanding_q + COUNT_W'(read_issue_i) - COUNT_W'(pair_done);

        if (read_issue_i || issue_skip) begin
          issue_pair_q <= issue_pair_q + 1'b1;
          if ((level_q == 3'd4) && (issue_pair[1:0] == 2'd3)) begin
            fetched_q <= 1'b0;
          end
        end
        if (l4_fetch) begin
          fetched_q <= 1'b1;
        end

        // first free way in issue order wins
        if (proc0 && (proc0_level != 3'd0) && !found_q && (node_free != 2'b00)) begin
          found_q        <= 1'b1;
          found_level_q  <= proc0_level;
          found_half_q   <= !node_free[0];
          found_pair_q   <= proc0_pair;
          found_way_q    <= first_free(cap_row_i[!node_free[0]^proc0_level[0]]);
          found_bucket_q <= cap_bucket_i[!node_free[0]^proc0_level[0]];
        end

        if (level_end) begin
          if (found_q || (level_q == 3'd4)) begin
            active_q <= 1'b0;
            done_q   <= 1'b1;
          end else begin
            level_q      <= level_q + 1'b1;
            issue_pair_q <= '0;
            fetched_q    <= 1'b0;
          end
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
  `INV_ASSERT(search_issue_wanted, read_issue_i |-> read_want_o)
  `INV_ASSERT_NEVER(search_ram_clash, l4_write && l4_fetch)
  `INV_ASSERT_NEVER(search_outstanding_wraps, (outstanding_q == '1) && read_issue_i)
  `INV_ASSERT_NEVER(search_pair_underflow, (outstanding_q == '0) && pair_done && !start_i)
  `INV_ASSERT(search_capture_spacing, cap_valid_i |-> !proc1_q)
  `INV_ASSERT(search_found_free, (done_o && found_o) |-> (path_len_o != '0))

endmodule
