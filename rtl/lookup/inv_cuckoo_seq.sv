// =============================================================================
// inv_cuckoo_seq.sv : exact-table command sequencer
// =============================================================================

`include "inv_assert.svh"

module inv_cuckoo_seq
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = NUM_BANKS_DEF,
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    parameter  int unsigned RULE_IDS     = rule_ids(NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES_DEF),
    localparam int unsigned ROW_BITS     = $clog2(bank_rows(BANK_ENTRIES)),
    localparam int unsigned STASH_W      = $clog2(STASH_ENTRIES),
    localparam int unsigned CANDIDATES   = 2 * WAYS + STASH_ENTRIES,
    localparam int unsigned MAX_MOVES    = 4,
    localparam int unsigned LEVEL_W      = 3,
    localparam int unsigned PAIR_W       = 2 * MAX_MOVES,
    localparam int unsigned WAY_W        = $clog2(WAYS),
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             ready_i,
    // commands
    input  logic                                             cmd_valid_i,
    input  inv_cmd_t                                         cmd_i,
    output logic                                             cmd_done_o,
    output inv_status_e                                      cmd_status_o,
    output logic                                             slot_req_o,
    input  logic                                             slot_gnt_i,
    output logic                                             slot_act_o,
    output logic         [ RULE_ID_W-1:0]                    slot_rule_o,
    output logic                                             slot_drain_o,
    output logic                                             rule_op_valid_o,
    output inv_rule_op_t                                     rule_op_o,
    input  logic                                             rule_op_done_i,
    output logic                                             prof_set_o,
    // bank state
    input  logic         [ NUM_BANKS-1:0][             31:0] seed_i,
    input  logic         [ NUM_BANKS-1:0][STASH_ENTRIES-1:0] stash_valid_i,
    // op held for the slot pipeline
    output logic         [BANK_SEL_W-1:0]                    bank_o,
    output logic                                             op_probe_o,
    output logic                                             op_read_o,
    output logic                                             op_write_a_o,
    output logic                                             op_write_b_o,
    output logic                                             op_stash_o,
    output logic                                             op_search_o,
    output logic         [   LEVEL_W-1:0]                    op_level_o,
    output logic         [    PAIR_W-1:0]                    op_pair_o,
    output logic         [           1:0]                    op_node_valid_o,
    output logic         [  ROW_BITS-1:0]                    op_row_a_o,
    output logic         [  ROW_BITS-1:0]                    op_row_b_o,
    output logic         [   STASH_W-1:0]                    op_stash_idx_o,
    output inv_bucket_t                                      wdata_o,
    // captured probe results and rows
    input  logic         [  ROW_BITS-1:0]                    root_bucket_a_i,
    input  logic         [  ROW_BITS-1:0]                    root_bucket_b_i,
    input  inv_key_t                                         probe_key_i,
    input  logic         [CANDIDATES-1:0]                    match_i,
    input  logic         [ RULE_ID_W-1:0]                    found_rule_i,
    input  logic                                             probe_done_i,
    input  inv_bucket_t  [           1:0]                    cap_row_i,
    input  logic                                             cap_valid_i,
    input  logic                                             slots_busy_i,
    input  logic                                             write_settling_i,
    input  logic                                             write_pending_i,
    // kick search
    output logic                                             search_start_o,
    output logic         [          31:0]                    search_seed_o,
    input  logic                                             search_want_i,
    input  logic         [  ROW_BITS-1:0]                    search_row_a_i,
    input  logic         [  ROW_BITS-1:0]                    search_row_b_i,
    input  logic         [   LEVEL_W-1:0]                    search_level_i,
    input  logic         [    PAIR_W-1:0]                    search_pair_i,
    input  logic         [           1:0]                    search_node_valid_i,
    output logic                                             search_issue_o,
    input  logic                                             search_done_i,
    input  logic                                             search_found_i,
    input  logic         [   LEVEL_W-1:0]                    search_len_i,
    input  logic                                             search_half_i,
    input  logic         [   MAX_MOVES:1][     ROW_BITS-1:0] search_bucket_i,
    input  logic         [   MAX_MOVES:0][        WAY_W-1:0] search_way_i
);

  localparam int unsigned COUNT_W = $clog2(BANK_ENTRIES + STASH_ENTRIES + 1);

  // slot kinds, stage at which each acts: probe 1 to 6, the rest 3
  typedef enum logic [2:0] {
    SLOT_PROBE   = 3'd0,
    SLOT_READ    = 3'd1,
    SLOT_WRITE_A = 3'd2,
    SLOT_WRITE_B = 3'd3,
    SLOT_STASH   = 3'd4
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e          kind;
    logic                search;
    logic [LEVEL_W-1:0]  level;
    logic [PAIR_W-1:0]   pair;
    logic [1:0]          node_valid;
    logic [ROW_BITS-1:0] row_a;
    logic [ROW_BITS-1:0] row_b;
    logic [STASH_W-1:0]  stash;
  } slot_t;

  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_PROFILE    = 4'd1,
    ST_PROBE      = 4'd2,
    ST_PROBE_WAIT = 4'd3,
    ST_DECIDE     = 4'd4,
    ST_SEARCH     = 4'd5,
    ST_MOVE_READ  = 4'd6,
    ST_MOVE_WAIT  = 4'd7,
    ST_MOVE_WRITE = 4'd8,
    ST_PREP_WAIT  = 4'd9,
    ST_COMMIT     = 4'd10,
    ST_REMOVE     = 4'd11,
    ST_RULE_WAIT  = 4'd12,
    ST_REWRITE    = 4'd13,
    ST_DONE       = 4'd14
  } state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================
  state_e                                         state_q;
  state_e                                         state_d;
  inv_status_e                                    status_q;
  inv_status_e                                    status_d;
  logic         [   BANK_SEL_W-1:0]               bank_q;
  logic         [   BANK_SEL_W-1:0]               bank_d;

  // slot request with its op
  logic                                           req_q;
  logic                                           req_d;
  slot_t                                          op_q;
  slot_t                                          op_d;
  logic                                           act_q;
  logic                                           act_d;
  logic                                           drain_q;
  logic                                           drain_d;
  logic         [    RULE_ID_W-1:0]               slot_rule_q;
  logic         [    RULE_ID_W-1:0]               slot_rule_d;
  inv_bucket_t                                    wdata_q;
  inv_bucket_t                                    wdata_d;

  // rule op
  logic                                           rule_valid_q;
  logic                                           rule_valid_d;
  inv_rule_op_t                                   rule_op_q;
  inv_rule_op_t                                   rule_op_d;
  logic                                           rule_done_q;
  logic                                           rule_done_d;

  // placement: path of moves, or the stash
  logic         [      LEVEL_W-1:0]               path_len_q;
  logic         [      LEVEL_W-1:0]               path_len_d;
  logic                                           path_half_q;
  logic                                           path_half_d;
  logic         [      MAX_MOVES:0][ROW_BITS-1:0] path_bucket_q;
  logic         [      MAX_MOVES:0][ROW_BITS-1:0] path_bucket_d;
  logic         [      MAX_MOVES:0][   WAY_W-1:0] path_way_q;
  logic         [      MAX_MOVES:0][   WAY_W-1:0] path_way_d;
  logic         [      LEVEL_W-1:0]               step_q;
  logic         [      LEVEL_W-1:0]               step_d;
  logic                                           to_stash_q;
  logic                                           to_stash_d;
  logic         [      STASH_W-1:0]               stash_slot_q;
  logic         [      STASH_W-1:0]               stash_slot_d;

  logic         [    NUM_BANKS-1:0][ COUNT_W-1:0] count_q;
  logic                                           count_inc;
  logic                                           count_dec;
  logic                                           prof_set;

  // ===========================================================================
  // Bank results of the active bank
  // ===========================================================================
  logic         [STASH_ENTRIES-1:0]               bank_stash_valid;
  logic                                           stash_free;
  logic         [      STASH_W-1:0]               stash_free_idx;
  logic         [             31:0]               bank_seed;

  assign bank_stash_valid = stash_valid_i[bank_q];
  assign stash_free       = !(&bank_stash_valid);
  assign bank_seed        = seed_i[bank_q];

  always_comb begin
    stash_free_idx = '0;
    for (int unsigned entry = STASH_ENTRIES; entry > 0; entry--) begin
      if (!bank_stash_valid[entry-1]) begin
        stash_free_idx = STASH_W'(entry - 1);
      end
    end
  end

  // location of the probed key: way of half A, way of half B, or stash entry
  logic               exists;
  logic               found_in_stash;
  logic               found_half;
  logic [  WAY_W-1:0] found_way;
  logic [STASH_W-1:0] found_stash;

  assign exists = |match_i;

  always_comb begin
    found_in_stash = 1'b0;
    found_half     = 1'b0;
    found_way      = '0;
    found_stash    = '0;
    for (int unsigned cand = CANDIDATES; cand > 0; cand--) begin
      if (match_i[cand-1]) begin
        found_in_stash = (cand > 2 * WAYS);
        found_half     = (cand > WAYS) && (cand <= 2 * WAYS);
        found_way      = WAY_W'((cand - 1) % WAYS);
        found_stash    = STASH_W'((cand - 1) % STASH_ENTRIES);
      end
    end
  end

  // a search read may take the op register in the cycle its holder is granted
  assign search_issue_o = (state_q == ST_SEARCH) && (!req_q || slot_gnt_i) && search_want_i;

  // ===========================================================================
  // Slot ops and row images
  // ===========================================================================
  inv_exact_entry_t new_entry;
  logic             move_half;
  inv_bucket_t      move_row;
  inv_bucket_t      commit_row;
  inv_bucket_t      remove_row;
  inv_bucket_t      rewrite_row;
  inv_exact_entry_t rewrite_entry;

  assign new_entry = '{valid: 1'b1, key: probe_key_i, rule_id: cmd_i.rule_id, prio: cmd_i.prio};

  // move of step i: the entry in way i-1 of bucket i-1 goes to bucket i
  assign move_half = path_half_q ^ step_q[0];

  always_comb begin
    move_row = cap_row_i[move_half];
    move_row[path_way_q[step_q]] = cap_row_i[!move_half][path_way_q[step_q-1'b1]];
  end

  always_comb begin
    commit_row = cap_row_i[path_half_q];
    commit_row[path_way_q[0]] = new_entry;
  end

  always_comb begin
    remove_row = cap_row_i[found_half];
    remove_row[found_way] = '0;
  end

  always_comb begin
    rewrite_row = cap_row_i[found_half];
    rewrite_row[found_way].prio = cmd_i.prio;
  end

  assign rewrite_entry = '{
          valid: 1'b1,
          key: probe_key_i,
          rule_id: found_rule_i,
          prio: cmd_i.prio
      };

  // a stash write carries its entry in way 0
  inv_bucket_t stash_insert_row;
  inv_bucket_t stash_rewrite_row;

  always_comb begin
    stash_insert_row     = '0;
    stash_insert_row[0]  = new_entry;
    stash_rewrite_row    = '0;
    stash_rewrite_row[0] = rewrite_entry;
  end

  function automatic slot_t probe_op();
    slot_t op;
    op      = '0;
    op.kind = SLOT_PROBE;
    return op;
  endfunction

  // pair read of buckets i and i-1 of the path, in opposite halves
  function automatic slot_t move_read_op(input logic half, input logic [ROW_BITS-1:0] bucket,
                                         input logic [ROW_BITS-1:0] prev_bucket);
    slot_t op;
    op       = '0;
    op.kind  = SLOT_READ;
    op.row_a = half ? prev_bucket : bucket;
    op.row_b = half ? bucket : prev_bucket;
    return op;
  endfunction

  function automatic slot_t write_op(input logic half, input logic [ROW_BITS-1:0] bucket);
    slot_t op;
    op       = '0;
    op.kind  = half ? SLOT_WRITE_B : SLOT_WRITE_A;
    op.row_a = bucket;
    op.row_b = bucket;
    return op;
  endfunction

  function automatic slot_t stash_op(input logic [STASH_W-1:0] entry);
    slot_t op;
    op       = '0;
    op.kind  = SLOT_STASH;
    op.stash = entry;
    return op;
  endfunction

  // ===========================================================================
  // Command state machine
  // ===========================================================================
  logic cmd_bank_ok;
  logic cmd_rule_ok;
  logic cmd_prefix_ok;
  logic pipe_idle;

  assign cmd_bank_ok = 32'(cmd_i.bank) < NUM_BANKS;
  assign cmd_rule_ok = 32'(cmd_i.rule_id) < RULE_IDS;
  assign cmd_prefix_ok = (32'(cmd_i.profile.src_prefix) <= MAX_PREFIX) &&
                         (32'(cmd_i.profile.dst_prefix) <= MAX_PREFIX);
  assign pipe_idle = !req_q && !slots_busy_i;

  always_comb begin
    state_d        = state_q;
    status_d       = status_q;
    bank_d         = bank_q;
    req_d          = req_q && !slot_gnt_i;
    op_d           = op_q;
    act_d          = act_q;
    drain_d        = drain_q;
    slot_rule_d    = slot_rule_q;
    wdata_d        = wdata_q;
    rule_valid_d   = rule_valid_q && !rule_op_done_i;
    rule_op_d      = rule_op_q;
    rule_done_d    = rule_done_q || rule_op_done_i;
    path_len_d     = path_len_q;
    path_half_d    = path_half_q;
    path_bucket_d  = path_bucket_q;
    path_way_d     = path_way_q;
    step_d         = step_q;
    to_stash_d     = to_stash_q;
    stash_slot_d   = stash_slot_q;
    count_inc      = 1'b0;
    count_dec      = 1'b0;
    prof_set       = 1'b0;
    search_start_o = 1'b0;

    case (state_q)
      ST_IDLE: begin
        if (cmd_valid_i && ready_i && pipe_idle && !rule_valid_q) begin
          bank_d      = cmd_i.bank[BANK_SEL_W-1:0];
          act_d       = 1'b0;
          drain_d     = 1'b0;
          rule_done_d = 1'b0;
          to_stash_d  = 1'b0;
          state_d     = ST_DONE;
          status_d    = ST_BAD_ARG;
          if (cmd_i.opcode == CMD_PROFILE_SET) begin
            if (cmd_bank_ok && cmd_prefix_ok) begin
              if (count_q[cmd_i.bank[BANK_SEL_W-1:0]] != '0) begin
                status_d = ST_BUSY;
              end else begin
                prof_set = 1'b1;
                status_d = ST_OK;
                state_d  = ST_PROFILE;
              end
            end
          end else if (cmd_i.opcode inside {CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY}) begin
            if (cmd_bank_ok && (cmd_rule_ok || (cmd_i.opcode != CMD_EXACT_INSERT))) begin
              req_d   = 1'b1;
              op_d    = probe_op();
              state_d = ST_PROBE;
            end
          end
        end
      end

      // the new mask register settles before completion
      ST_PROFILE: begin
        state_d = ST_DONE;
      end

      ST_PROBE: begin
        if (slot_gnt_i) begin
          state_d = ST_PROBE_WAIT;
        end
      end

      ST_PROBE_WAIT: begin
        if (probe_done_i) begin
          state_d = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        if (cmd_i.opcode == CMD_EXACT_INSERT) begin
          path_len_d       = '0;
          path_bucket_d[0] = root_bucket_a_i;
          path_half_d      = 1'b0;
          path_way_d[0]    = bucket_free_way(cap_row_i[0]);
          if (exists) begin
            status_d = ST_EXISTS;
            state_d  = ST_DONE;
          end else if (!bucket_full(cap_row_i[0]) || !bucket_full(cap_row_i[1])) begin
            if (bucket_full(cap_row_i[0])) begin
              path_bucket_d[0] = root_bucket_b_i;
              path_half_d      = 1'b1;
              path_way_d[0]    = bucket_free_way(cap_row_i[1]);
            end
            rule_valid_d = 1'b1;
            rule_op_d    = '{kind: RULE_PREP, rule_id: cmd_i.rule_id, timeout: cmd_i.timeout};
            state_d      = ST_PREP_WAIT;
          end else begin
            search_start_o = 1'b1;
            state_d        = ST_SEARCH;
          end
        end else if (cmd_i.opcode == CMD_EXACT_DELETE) begin
          if (!exists) begin
            status_d = ST_NOT_FOUND;
            state_d  = ST_DONE;
          end else begin
            req_d = 1'b1;
            op_d = found_in_stash ? stash_op(found_stash) :
                write_op(found_half, found_half ? root_bucket_b_i : root_bucket_a_i);
            wdata_d = found_in_stash ? inv_bucket_t'('0) : remove_row;
            drain_d = 1'b1;
            slot_rule_d = found_rule_i;
            state_d = ST_REMOVE;
          end
        end else begin
          if (!exists) begin
            status_d = ST_NOT_FOUND;
            state_d  = ST_DONE;
          end else begin
            rule_valid_d = 1'b1;
            rule_op_d    = '{kind: RULE_TIMEOUT, rule_id: found_rule_i, timeout: cmd_i.timeout};
            state_d      = ST_RULE_WAIT;
          end
        end
      end

      ST_SEARCH: begin
        if (search_issue_o) begin
          req_d = 1'b1;
          op_d = '{
              kind: SLOT_READ,
              search: 1'b1,
              level: search_level_i,
              pair: search_pair_i,
              node_valid: search_node_valid_i,
              row_a: search_row_a_i,
              row_b: search_row_b_i,
              stash: '0
          };
        end
        if (search_done_i) begin
          if (search_found_i) begin
            path_len_d  = search_len_i;
            path_half_d = search_half_i;
            path_way_d  = search_way_i;
            for (int unsigned move = 1; move <= MAX_MOVES; move++) begin
              path_bucket_d[move] = search_bucket_i[move];
            end
            path_bucket_d[0] = search_half_i ? root_bucket_b_i : root_bucket_a_i;
            step_d = search_len_i;
            rule_valid_d = 1'b1;
            rule_op_d = '{kind: RULE_PREP, rule_id: cmd_i.rule_id, timeout: cmd_i.timeout};
            req_d = 1'b1;
            op_d = move_read_op(
              search_half_i ^ search_len_i[0],
              search_bucket_i[search_len_i],
              path_bucket_d[search_len_i-1'b1]
            );
            state_d = ST_MOVE_READ;
          end else if (stash_free) begin
            to_stash_d   = 1'b1;
            stash_slot_d = stash_free_idx;
            rule_valid_d = 1'b1;
            rule_op_d    = '{kind: RULE_PREP, rule_id: cmd_i.rule_id, timeout: cmd_i.timeout};
            state_d      = ST_PREP_WAIT;
          end else begin
            status_d = ST_FULL;
            state_d  = ST_DONE;
          end
        end
      end

      ST_MOVE_READ: begin
        if (slot_gnt_i) begin
          state_d = ST_MOVE_WAIT;
        end
      end

      ST_MOVE_WAIT: begin
        if (cap_valid_i) begin
          req_d   = 1'b1;
          op_d    = write_op(move_half, path_bucket_q[step_q]);
          wdata_d = move_row;
          state_d = ST_MOVE_WRITE;
        end
      end

      // copy before invalidate: the next step overwrites the old copy
      ST_MOVE_WRITE: begin
        if (slot_gnt_i) begin
          step_d = step_q - 1'b1;
          if (step_q == LEVEL_W'(1'b1)) begin
            state_d = ST_PREP_WAIT;
          end else begin
            req_d = 1'b1;
            op_d = move_read_op(!move_half, path_bucket_q[step_q-1'b1], path_bucket_q[step_q-2'd2]);
            state_d = ST_MOVE_READ;
          end
        end
      end

      // the last move's row must be written before the commit row replaces it
      ST_PREP_WAIT: begin
        if (rule_done_q && !write_settling_i) begin
          req_d = 1'b1;
          op_d = to_stash_q ? stash_op(stash_slot_q) : write_op(path_half_q, path_bucket_q[0]);
          wdata_d = to_stash_q ? stash_insert_row : commit_row;
          act_d = 1'b1;
          slot_rule_d = cmd_i.rule_id;
          state_d = ST_COMMIT;
        end
      end

      ST_COMMIT: begin
        if (slot_gnt_i) begin
          count_inc = 1'b1;
          status_d  = ST_OK;
          state_d   = ST_DONE;
        end
      end

      ST_REMOVE: begin
        if (slot_gnt_i) begin
          count_dec    = 1'b1;
          rule_valid_d = 1'b1;
          rule_op_d    = '{kind: RULE_DEACTIVATE, rule_id: found_rule_i, timeout: '0};
          state_d      = ST_RULE_WAIT;
        end
      end

      ST_RULE_WAIT: begin
        if (rule_done_q && !write_settling_i) begin
          if (cmd_i.opcode == CMD_EXACT_DELETE) begin
            status_d = ST_OK;
            state_d  = ST_DONE;
          end else begin
            req_d = 1'b1;
            op_d = found_in_stash ? stash_op(found_stash) :
                write_op(found_half, found_half ? root_bucket_b_i : root_bucket_a_i);
            wdata_d = found_in_stash ? stash_rewrite_row : rewrite_row;
            act_d = 1'b1;
            slot_rule_d = found_rule_i;
            state_d = ST_REWRITE;
          end
        end
      end

      ST_REWRITE: begin
        if (slot_gnt_i) begin
          status_d = ST_OK;
          state_d  = ST_DONE;
        end
      end

      ST_DONE: begin
        act_d   = 1'b0;
        drain_d = 1'b0;
        state_d = ST_IDLE;
      end

      default: state_d = ST_IDLE;
    endcase

    // a new rule op starts its own completion flag
    if (rule_valid_d && !rule_valid_q) begin
      rule_done_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      status_q      <= ST_OK;
      bank_q        <= '0;
      req_q         <= 1'b0;
      op_q          <= '0;
      act_q         <= 1'b0;
      drain_q       <= 1'b0;
      slot_rule_q   <= '0;
      rule_valid_q  <= 1'b0;
      rule_op_q     <= '0;
      rule_done_q   <= 1'b0;
      path_len_q    <= '0;
      path_half_q   <= 1'b0;
      path_bucket_q <= '0;
      path_way_q    <= '0;
      step_q        <= '0;
      to_stash_q    <= 1'b0;
      stash_slot_q  <= '0;
    end else begin
      state_q       <= state_d;
      status_q      <= status_d;
      bank_q        <= bank_d;
      req_q         <= req_d;
      op_q          <= op_d;
      act_q         <= act_d;
      drain_q       <= drain_d;
      slot_rule_q   <= slot_rule_d;
      rule_valid_q  <= rule_valid_d;
      rule_op_q     <= rule_op_d;
      rule_done_q   <= rule_done_d;
      path_len_q    <= path_len_d;
      path_half_q   <= path_half_d;
      path_bucket_q <= path_bucket_d;
      path_way_q    <= path_way_d;
      step_q        <= step_d;
      to_stash_q    <= to_stash_d;
      stash_slot_q  <= stash_slot_d;
    end
  end

  // write data is held from the grant to the lookup stage
  always_ff @(posedge clk_i) begin
    wdata_q <= wdata_d;
  end

  // ===========================================================================
  // Entry counts
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_inc) begin
      count_q[bank_q] <= count_q[bank_q] + 1'b1;
    end else if (count_dec) begin
      count_q[bank_q] <= count_q[bank_q] - 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign cmd_done_o      = (state_q == ST_DONE);
  assign cmd_status_o    = status_q;
  assign slot_req_o      = req_q;
  assign slot_act_o      = act_q;
  assign slot_rule_o     = slot_rule_q;
  assign slot_drain_o    = drain_q;
  assign rule_op_valid_o = rule_valid_q;
  assign rule_op_o       = rule_op_q;
  assign prof_set_o      = prof_set;
  assign search_seed_o   = bank_seed;
  assign wdata_o         = wdata_q;

  assign bank_o          = bank_q;
  assign op_probe_o      = (op_q.kind == SLOT_PROBE);
  assign op_read_o       = (op_q.kind == SLOT_READ);
  assign op_write_a_o    = (op_q.kind == SLOT_WRITE_A);
  assign op_write_b_o    = (op_q.kind == SLOT_WRITE_B);
  assign op_stash_o      = (op_q.kind == SLOT_STASH);
  assign op_search_o     = op_q.search;
  assign op_level_o      = op_q.level;
  assign op_pair_o       = op_q.pair;
  assign op_node_valid_o = op_q.node_valid;
  assign op_row_a_o      = op_q.row_a;
  assign op_row_b_o      = op_q.row_b;
  assign op_stash_idx_o  = op_q.stash;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(cuckoo_grant_requested, slot_gnt_i |-> slot_req_o)
  `INV_ASSERT(cuckoo_op_held, (slot_req_o && !slot_gnt_i) |=> ($stable(op_q) && slot_req_o))
  `INV_ASSERT(cuckoo_rule_done_requested, rule_op_done_i |-> rule_op_valid_o)
  `INV_ASSERT(cuckoo_rule_op_held, (rule_op_valid_o && !rule_op_done_i) |=> $stable(rule_op_o))
  `INV_ASSERT(cuckoo_cmd_held, (cmd_valid_i && !cmd_done_o) |=> (cmd_valid_i && $stable(cmd_i)))
  `INV_ASSERT(cuckoo_no_cmd_before_ready, cmd_valid_i |-> ready_i)
  `INV_ASSERT(cuckoo_wdata_held, write_pending_i |-> $stable(wdata_q))
  `INV_ASSERT(cuckoo_one_location, (state_q == ST_DECIDE) |-> $onehot0(match_i))
  `INV_ASSERT(cuckoo_prep_before_commit,
              (slot_gnt_i && slot_act_o && (cmd_i.opcode == CMD_EXACT_INSERT)) |-> rule_done_q)
  `INV_ASSERT_NEVER(cuckoo_request_after_done, cmd_done_o && slot_req_o)

`ifndef SYNTHESIS
  // copy before invalidate: a move or the commit only overwrites the entry
  // that the step before has already copied to its other bucket
  inv_exact_entry_t moved_entry_q;
  logic             move_build;
  logic             commit_build;

  assign move_build = (state_q == ST_MOVE_WAIT) && cap_valid_i;
  assign commit_build = (state_q == ST_PREP_WAIT) && rule_done_q && !write_settling_i && !to_stash_q;

  always_ff @(posedge clk_i) begin
    if (move_build) begin
      moved_entry_q <= cap_row_i[!move_half][path_way_q[step_q-1'b1]];
    end
  end

  `INV_ASSERT(
      cuckoo_last_move_into_free,
      (move_build && (step_q == path_len_q)) |-> !cap_row_i[move_half][path_way_q[step_q]].valid)
  `INV_ASSERT(
      cuckoo_move_over_copy,
      (move_build && (step_q != path_len_q)) |-> (cap_row_i[move_half][path_way_q[step_q]] == moved_entry_q))
  `INV_ASSERT(
      cuckoo_commit_over_copy,
      (commit_build && (path_len_q != '0)) |-> (cap_row_i[path_half_q][path_way_q[0]] == moved_entry_q))
  `INV_ASSERT(cuckoo_commit_into_free,
              (commit_build && (path_len_q == '0)) |-> !cap_row_i[path_half_q][path_way_q[0]].valid)
`endif
  `INV_ASSERT_NEVER(cuckoo_count_overflow,
                    count_inc && (32'(count_q[bank_q]) >= BANK_ENTRIES + STASH_ENTRIES))
  `INV_ASSERT_NEVER(cuckoo_count_underflow, count_dec && (count_q[bank_q] == '0))

endmodule
