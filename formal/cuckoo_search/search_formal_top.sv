// =============================================================================
// search_formal_top.sv : kick search against a free table
// =============================================================================

// One search starts in the first cycle after reset. Its node lists, level-4
// RAM and every other register without reset start free, which covers what
// any earlier search can leave behind, because a start reloads every control
// register of the search. The table is a free image held for the whole
// search, as no table write falls inside one. Keys carry KEY_BITS free low
// bits and zeros above. Reads are issued when the search wants one and the
// environment allows, and return in order with the rows of the image, as
// the slot pipeline returns them. The full flag of a queried bucket is that
// of the image. EAGER issues and returns every read as early as allowed.
// WALK replaces the path properties by the pair walk of a failed search and
// the lemmas that make it inductive from any state.
module search_formal_top
  import inv_pkg::*;
#(
    parameter  int unsigned BANK_ENTRIES = 32,
    parameter  int unsigned KEY_BITS     = 6,
    parameter  int unsigned QUEUE_DEPTH  = 4,
    parameter  bit          FIXED_SEED   = 1'b1,
    parameter  bit          COMPLETE     = 1'b1,
    parameter  bit          EAGER        = 1'b0,
    parameter  int unsigned REACH        = 0,
    parameter  bit          REACH_FAIL   = 1'b0,
    parameter  bit          WALK         = 1'b0,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned MAX_MOVES    = 4,
    localparam int unsigned LEVEL_W      = 3,
    localparam int unsigned PAIR_W       = 2 * MAX_MOVES,
    localparam int unsigned WAY_W        = $clog2(WAYS),
    localparam int unsigned QUEUE_W      = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                                   clk_i,
    input logic                                                   issue_i,
    input logic                                                   return_i,
    input logic [ ROW_BITS-1:0]                                   root_a_i,
    input logic [ ROW_BITS-1:0]                                   root_b_i,
    input logic [         31:0]                                   seed_i,
    input logic [          1:0][ROWS-1:0][WAYS-1:0]               valid_i,
    input logic [          1:0][ROWS-1:0][WAYS-1:0][KEY_BITS-1:0] key_i,
    // any path, which must not be valid when the search fails
    input logic [  LEVEL_W-1:0]                                   other_len_i,
    input logic                                                   other_half_i,
    input logic [MAX_MOVES:1][ ROW_BITS-1:0]                      other_bucket_i,
    input logic [MAX_MOVES:0][    WAY_W-1:0]                      other_way_i
);

  // ===========================================================================
  // Reset, image and roots
  // ===========================================================================
  // The image and roots are taken in the reset cycle and held.
  logic                                           first_q = 1'b1;
  logic                                           rst_n;
  logic [    31:0]                                seed_q;
  logic [     1:0][ROWS-1:0][WAYS-1:0]            valid_q;
  logic [     1:0][ROWS-1:0][WAYS-1:0][KEY_BITS-1:0] key_q;
  logic [ROW_BITS-1:0]                            root_a_q;
  logic [ROW_BITS-1:0]                            root_b_q;

  always @(posedge clk_i) begin
    first_q <= 1'b0;
    if (first_q) begin
      seed_q   <= FIXED_SEED ? '0 : seed_i;
      valid_q  <= valid_i;
      key_q    <= key_i;
      root_a_q <= root_a_i;
      root_b_q <= root_b_i;
    end
  end

  assign rst_n = !first_q;

  // ===========================================================================
  // Read queue and captures
  // ===========================================================================
  typedef struct packed {
    logic [ROW_BITS-1:0] row_a;
    logic [ROW_BITS-1:0] row_b;
    logic [LEVEL_W-1:0]  level;
    logic [PAIR_W-1:0]   pair;
    logic [1:0]          node_valid;
  } read_t;

  read_t [QUEUE_DEPTH-1:0] queue_q;
  logic  [    QUEUE_W-1:0] count_q;
  logic                    read_want;
  logic  [   ROW_BITS-1:0] read_row_a;
  logic  [   ROW_BITS-1:0] read_row_b;
  logic  [    LEVEL_W-1:0] read_level;
  logic  [     PAIR_W-1:0] read_pair;
  logic  [            1:0] read_node_valid;
  logic                    read_issue;
  logic                    read_return;
  logic                    active_q;

  // capture registers hold the probed rows until the first read returns
  logic                                    cap_valid_q;
  logic [        1:0][    WAYS-1:0]        cap_entry_valid_q;
  logic [        1:0][    WAYS-1:0][KEY_BITS-1:0] cap_key_q;
  logic [  LEVEL_W-1:0]                    cap_level_q;
  logic [   PAIR_W-1:0]                    cap_pair_q;
  logic [        1:0]                      cap_node_valid_q;
  inv_bucket_t [1:0]                       cap_row;

  assign read_issue  = active_q && (EAGER || issue_i) && read_want && (count_q < QUEUE_W'(QUEUE_DEPTH));
  assign read_return = (EAGER || return_i) && (count_q != '0);

  always @(posedge clk_i) begin
    if (!rst_n) begin
      count_q     <= '0;
      cap_valid_q <= 1'b0;
    end else begin
      count_q     <= count_q + QUEUE_W'(read_issue) - QUEUE_W'(read_return);
      cap_valid_q <= read_return;
    end
    if (read_return) begin
      for (int unsigned slot = 0; slot + 1 < QUEUE_DEPTH; slot++) begin
        queue_q[slot] <= queue_q[slot+1];
      end
    end
    if (read_issue) begin
      queue_q[32'(count_q)-32'(read_return)] <= '{
          row_a: read_row_a,
          row_b: read_row_b,
          level: read_level,
          pair: read_pair,
          node_valid: read_node_valid
      };
    end
  end

  always @(posedge clk_i) begin
    if (first_q) begin
      cap_entry_valid_q[0] <= valid_i[0][root_a_i];
      cap_entry_valid_q[1] <= valid_i[1][root_b_i];
      cap_key_q[0]         <= key_i[0][root_a_i];
      cap_key_q[1]         <= key_i[1][root_b_i];
    end else if (read_return) begin
      cap_entry_valid_q[0] <= valid_q[0][queue_q[0].row_a];
      cap_entry_valid_q[1] <= valid_q[1][queue_q[0].row_b];
      cap_key_q[0]         <= key_q[0][queue_q[0].row_a];
      cap_key_q[1]         <= key_q[1][queue_q[0].row_b];
      cap_level_q          <= queue_q[0].level;
      cap_pair_q           <= queue_q[0].pair;
      cap_node_valid_q     <= queue_q[0].node_valid;
    end
  end

  always @(*) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        cap_row[half][way]       = '0;
        cap_row[half][way].valid = cap_entry_valid_q[half][way];
        cap_row[half][way].key   = inv_key_t'(cap_key_q[half][way]);
      end
    end
  end

  // ===========================================================================
  // Full flags of the queried buckets
  // ===========================================================================
  logic [1:0][WAYS-1:0][ROW_BITS-1:0] query_row;
  logic [1:0][WAYS-1:0]               full;

  always @(*) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        full[half][way] = &valid_q[half][query_row[half][way]];
      end
    end
  end

  // ===========================================================================
  // Search
  // ===========================================================================
  logic                             started_q;
  logic                             roots_full;
  logic                             start;
  logic                             done;
  logic                             found;
  logic [  LEVEL_W-1:0]             path_len;
  logic                             path_half;
  logic [MAX_MOVES:1][ROW_BITS-1:0] path_bucket;
  logic [MAX_MOVES:0][   WAY_W-1:0] path_way;

  always @(*) begin
    roots_full = 1'b1;
    for (int unsigned way = 0; way < WAYS; way++) begin
      roots_full = roots_full && cap_entry_valid_q[0][way] && cap_entry_valid_q[1][way];
    end
  end

  assign start = rst_n && !started_q && roots_full;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (start) begin
        active_q <= 1'b1;
      end else if (done) begin
        active_q <= 1'b0;
      end
    end
  end

  inv_cuckoo_search #(
      .BANK_ENTRIES(BANK_ENTRIES)
  ) u_search (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .start_i          (start),
      .bucket_a_i       (root_a_q),
      .bucket_b_i       (root_b_q),
      .seed_i           (seed_q),
      .read_want_o      (read_want),
      .read_row_a_o     (read_row_a),
      .read_row_b_o     (read_row_b),
      .read_level_o     (read_level),
      .read_pair_o      (read_pair),
      .read_node_valid_o(read_node_valid),
      .read_issue_i     (read_issue),
      .cap_valid_i      (cap_valid_q),
      .cap_level_i      (cap_level_q),
      .cap_pair_i       (cap_pair_q),
      .cap_node_valid_i (cap_node_valid_q),
      .cap_row_i        (cap_row),
      .query_row_o      (query_row),
      .full_i           (full),
      .done_o           (done),
      .found_o          (found),
      .path_len_o       (path_len),
      .path_half_o      (path_half),
      .path_bucket_o    (path_bucket),
      .path_way_o       (path_way)
  );

  // ===========================================================================
  // Paths against the image
  // ===========================================================================
  // alternate bucket of every slot, in the other half
  logic [1:0][ROWS-1:0][WAYS-1:0][ROW_BITS-1:0] alternate;

  always @(*) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          logic [31:0]      hash;
          logic [ROW_W-1:0] other;
          hash  = crc32c_key(seed_q, inv_key_t'(key_q[half][row][way]));
          other = (half == 0) ? bucket_b(hash, ROW_BITS) : bucket_a(hash, ROW_BITS);
          alternate[half][row][way] = other[ROW_BITS-1:0];
        end
      end
    end
  end

  function automatic logic path_valid(input logic [LEVEL_W-1:0] length, input logic half,
                                      input logic [MAX_MOVES:1][ROW_BITS-1:0] bucket,
                                      input logic [MAX_MOVES:0][WAY_W-1:0] way);
    logic [MAX_MOVES:0][ROW_BITS-1:0] node_bucket;
    logic [MAX_MOVES:0]               node_half;
    logic                             valid;
    node_bucket[0] = half ? root_b_q : root_a_q;
    for (int unsigned move = 1; move <= MAX_MOVES; move++) begin
      node_bucket[move] = bucket[move];
    end
    for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
      node_half[move] = half ^ move[0];
    end
    valid = (length >= LEVEL_W'(1)) && (length <= LEVEL_W'(MAX_MOVES));
    for (int unsigned move = 0; move < MAX_MOVES; move++) begin
      if ((move < 32'(length))
          && (!valid_q[node_half[move]][node_bucket[move]][way[move]]
              || (alternate[node_half[move]][node_bucket[move]][way[move]] != node_bucket[move+1]))) begin
        valid = 1'b0;
      end
    end
    for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
      if ((move == 32'(length)) && valid_q[node_half[move]][node_bucket[move]][way[move]]) begin
        valid = 1'b0;
      end
    end
    for (int unsigned left = 0; left <= MAX_MOVES; left++) begin
      for (int unsigned right = left + 2; right <= MAX_MOVES; right += 2) begin
        if ((right <= 32'(length)) && (node_bucket[left] == node_bucket[right])) begin
          valid = 1'b0;
        end
      end
    end
    return valid;
  endfunction

  logic found_ok;
  logic other_ok;

  assign found_ok = path_valid(path_len, path_half, path_bucket, path_way);
  assign other_ok = path_valid(other_len_i, other_half_i, other_bucket_i, other_way_i);

  // ===========================================================================
  // Pair walk
  // ===========================================================================
  // Pairs are numbered in breadth-first order: the roots, then 4, 16 and 64
  // pairs. A pair is done once the check stage has looked at its children,
  // or once the search has skipped it because both its nodes are dead.
  localparam int unsigned PAIRS = 85;

  function automatic logic [LEVEL_W-1:0] pair_level(input int unsigned index);
    return (index == 0) ? 3'd0 : (index < 5) ? 3'd1 : (index < 21) ? 3'd2 : 3'd3;
  endfunction

  function automatic logic [PAIR_W-1:0] pair_number(input int unsigned index);
    return (index == 0) ? '0 : (index < 5) ? PAIR_W'(index - 1) : (index < 21) ?
        PAIR_W'(index - 5) : PAIR_W'(index - 21);
  endfunction

  function automatic logic pair_is(input int unsigned index, input logic [LEVEL_W-1:0] level,
                                   input logic [PAIR_W-1:0] pair);
    return (level == pair_level(index)) && (pair == pair_number(index));
  endfunction

  logic             searched_q;
  logic [PAIRS-1:0] done_pair_q;
  logic [PAIRS-1:0] behind;
  logic [PAIRS-1:0] in_flight;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      searched_q <= 1'b0;
    end else if (start) begin
      searched_q <= 1'b1;
    end
    if (start) begin
      done_pair_q <= '0;
    end else begin
      for (int unsigned index = 0; index < PAIRS; index++) begin
        if ((u_search.check_valid_q && pair_is(index, u_search.check_level_q, u_search.check_pair_q))
            || (u_search.issue_skip
                && pair_is(index, u_search.issue_level_q, PAIR_W'(u_search.issue_pair_q)))) begin
          done_pair_q[index] <= 1'b1;
        end
      end
    end
  end

  // pairs behind the issue pointer, and pairs read but not yet checked
  always @(*) begin
    for (int unsigned index = 0; index < PAIRS; index++) begin
      behind[index] = u_search.issued_all_q || (u_search.issue_level_q > pair_level(index))
          || ((u_search.issue_level_q == pair_level(index))
              && (PAIR_W'(u_search.issue_pair_q) > pair_number(index)));
      in_flight[index] = (cap_valid_q && pair_is(index, cap_level_q, cap_pair_q))
          || (u_search.hash1_valid_q && pair_is(index, u_search.hash1_level_q, u_search.hash1_pair_q))
          || (u_search.hash2_valid_q && pair_is(index, u_search.hash2_level_q, u_search.hash2_pair_q))
          || (u_search.check_valid_q && pair_is(index, u_search.check_level_q, u_search.check_pair_q));
      for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if ((slot < 32'(count_q)) && pair_is(index, queue_q[slot].level, queue_q[slot].pair)) begin
          in_flight[index] = 1'b1;
        end
      end
    end
  end

  logic pipe_empty;
  logic pointer_ok;
  logic levels_ok;

  assign pipe_empty = (count_q == '0) && !cap_valid_q && !u_search.hash1_valid_q
                   && !u_search.hash2_valid_q && !u_search.check_valid_q;

  // The issue pointer stays on a pair of levels 1 to 3 until every pair has
  // been issued, and no pair read is tagged as the fetch of a found bucket.
  always @(*) begin
    case (u_search.issue_level_q)
      3'd1: pointer_ok = !u_search.issued_all_q && (u_search.issue_pair_q < 6'd4);
      3'd2: pointer_ok = !u_search.issued_all_q && (u_search.issue_pair_q < 6'd16);
      3'd3: pointer_ok = !u_search.issued_all_q;
      3'd4: pointer_ok = u_search.issued_all_q && (u_search.issue_pair_q == '0);
      default: pointer_ok = 1'b0;
    endcase
    levels_ok = !cap_valid_q || (cap_level_q != '0);
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if ((slot < 32'(count_q)) && (queue_q[slot].level == '0)) begin
        levels_ok = 1'b0;
      end
    end
  end

  // Lemmas of the unbounded walk proof. With the lemmas the last property
  // is inductive, so a two-step induction proves it for every depth.
  logic searching;

  assign searching = rst_n && searched_q && !u_search.found_q;

  always @(posedge clk_i) begin
    if (WALK && rst_n) begin
      if (!started_q) begin
        assert (!searched_q);
      end
      if (!searched_q) begin
        assert (!active_q && !u_search.active_q && !u_search.done_q && !u_search.found_q
                && !u_search.fetch_want_q && !u_search.fetch_wait_q && !u_search.fetch_back_q
                && pipe_empty && (u_search.outstanding_q == '0));
      end else begin
        assert (pointer_ok);
        assert (32'(u_search.outstanding_q) == 32'(count_q) + 32'(cap_valid_q));
      end
      if (searching) begin
        assert (!u_search.fetch_want_q && !u_search.fetch_wait_q && !u_search.fetch_back_q);
        assert (u_search.active_q || pipe_empty);
        assert (levels_ok);
        assert ((behind & ~done_pair_q & ~in_flight) == '0);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(posedge clk_i) begin
    if (rst_n && (REACH == 0) && !REACH_FAIL && done) begin
      if (WALK) begin
        assert (found || ((&done_pair_q) && (count_q == '0) && !cap_valid_q));
      end else begin
        assert (!found || found_ok);
        assert (!COMPLETE || found || !other_ok);
        assert ((count_q == '0) && !cap_valid_q);
      end
    end
  end

  // reach checks, expected to fail: a path of REACH moves, or a failure,
  // is reported
  always @(posedge clk_i) begin
    if (rst_n && (REACH != 0)) begin
      assert (!(done && found && (32'(path_len) == REACH)));
    end
    if (rst_n && REACH_FAIL) begin
      assert (!(done && !found));
    end
  end

endmodule
