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

  // probe results
  logic         [     ROW_BITS-1:0]               root_bucket_a;
  logic         [     ROW_BITS-1:0]               root_bucket_b;
  inv_key_t                                       probe_key;
  logic         [   CANDIDATES-1:0]               match;
  logic         [    RULE_ID_W-1:0]               found_rule;

  // rows of the last probe or read, by half
  inv_bucket_t  [              1:0]               cap_row;
  logic                                           cap_valid;
  logic                                           cap_search;
  logic         [      LEVEL_W-1:0]               cap_level;
  logic         [       PAIR_W-1:0]               cap_pair;
  logic         [              1:0]               cap_node_valid;
  logic         [              1:0][ROW_BITS-1:0] cap_bucket;
  logic                                           probe_back;
  logic                                           slots_busy;
  logic                                           write_settling;
  logic                                           write_in_flight;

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
  logic                                           search_start;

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

  assign exists = |match;

  always_comb begin
    found_in_stash = 1'b0;
    found_half     = 1'b0;
    found_way      = '0;
    found_stash    = '0;
    for (int unsigned cand = CANDIDATES; cand > 0; cand--) begin
      if (match[cand-1]) begin
        found_in_stash = (cand > 2 * WAYS);
        found_half     = (cand > WAYS) && (cand <= 2 * WAYS);
        found_way      = WAY_W'((cand - 1) % WAYS);
        found_stash    = STASH_W'((cand - 1) % STASH_ENTRIES);
      end
    end
  end

  // ===========================================================================
  // Kick search
  // ===========================================================================
  logic                              search_read_want;
  logic [ROW_BITS-1:0]               search_row_a;
  logic [ROW_BITS-1:0]               search_row_b;
  logic [ LEVEL_W-1:0]               search_level;
  logic [  PAIR_W-1:0]               search_pair;
  logic [         1:0]               search_node_valid;
  logic                              search_issue;
  logic                              search_cap;
  logic                              search_done;
  logic                              search_found;
  logic [ LEVEL_W-1:0]               search_len;
  logic                              search_half;
  logic [ MAX_MOVES:1][ROW_BITS-1:0] search_bucket;
  logic [ MAX_MOVES:0][   WAY_W-1:0] search_way;

  assign search_issue = (state_q == ST_SEARCH) && !req_q && search_read_want;
  assign search_cap   = cap_valid && cap_search;

  inv_cuckoo_search #(
      .BANK_ENTRIES(BANK_ENTRIES)
  ) u_search (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (search_start),
      .bucket_a_i       (root_bucket_a),
      .bucket_b_i       (root_bucket_b),
      .seed_i           (bank_seed),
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
      .cap_bucket_i     (cap_bucket),
      .cap_row_i        (cap_row),
      .done_o           (search_done),
      .found_o          (search_found),
      .path_len_o       (search_len),
      .path_half_o      (search_half),
      .path_bucket_o    (search_bucket),
      .path_way_o       (search_way)
  );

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

  assign new_entry = '{valid: 1'b1, key: probe_key, rule_id: cmd_i.rule_id, prio: cmd_i.prio};

  // move of step i: the entry in way i-1 of bucket i-1 goes to bucket i
  assign move_half = path_half_q ^ step_q[0];

  always_comb begin
    move_row = cap_row[move_half];
    move_row[path_way_q[step_q]] = cap_row[!move_half][path_way_q[step_q-1'b1]];
  end

  always_comb begin
    commit_row = cap_row[path_half_q];
    commit_row[path_way_q[0]] = new_entry;
  end

  always_comb begin
    remove_row = cap_row[found_half];
    remove_row[found_way] = '0;
  end

  always_comb begin
    rewrite_row = cap_row[found_half];
    rewrite_row[found_way].prio = cmd_i.prio;
  end

  assign rewrite_entry = '{valid: 1'b1, key: probe_key, rule_id: found_rule, prio: cmd_i.prio};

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
  assign cmd_prefix_ok = (cmd_i.profile.src_prefix <= 6'd32) && (cmd_i.profile.dst_prefix <= 6'd32);
  assign pipe_idle = !req_q && !slots_busy;

  always_comb begin
    state_d       = state_q;
    status_d      = status_q;
    bank_d        = bank_q;
    req_d         = req_q && !slot_gnt_i;
    op_d          = op_q;
    act_d         = act_q;
    drain_d       = drain_q;
    slot_rule_d   = slot_rule_q;
    wdata_d       = wdata_q;
    rule_valid_d  = rule_valid_q && !rule_op_done_i;
    rule_op_d     = rule_op_q;
    rule_done_d   = rule_done_q || rule_op_done_i;
    path_len_d    = path_len_q;
    path_half_d   = path_half_q;
    path_bucket_d = path_bucket_q;
    path_way_d    = path_way_q;
    step_d        = step_q;
    to_stash_d    = to_stash_q;
    stash_slot_d  = stash_slot_q;
    count_inc     = 1'b0;
    count_dec     = 1'b0;
    prof_set      = 1'b0;
    search_start  = 1'b0;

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
        if (probe_back) begin
          state_d = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        if (cmd_i.opcode == CMD_EXACT_INSERT) begin
          path_len_d       = '0;
          path_bucket_d[0] = root_bucket_a;
          path_half_d      = 1'b0;
          path_way_d[0]    = first_free(cap_row[0]);
          if (exists) begin
            status_d = ST_EXISTS;
            state_d  = ST_DONE;
          end else if (!row_full(cap_row[0]) || !row_full(cap_row[1])) begin
            if (row_full(cap_row[0])) begin
              path_bucket_d[0] = root_bucket_b;
              path_half_d      = 1'b1;
              path_way_d[0]    = first_free(cap_row[1]);
            end
            rule_valid_d = 1'b1;
            rule_op_d    = '{kind: RULE_PREP, rule_id: cmd_i.rule_id, timeout: cmd_i.timeout};
            state_d      = ST_PREP_WAIT;
          end else begin
            search_start = 1'b1;
            state_d      = ST_SEARCH;
          end
        end else if (cmd_i.opcode == CMD_EXACT_DELETE) begin
          if (!exists) begin
            status_d = ST_NOT_FOUND;
            state_d  = ST_DONE;
          end else begin
            req_d = 1'b1;
            op_d = found_in_stash ? stash_op(found_stash) :
                write_op(found_half, found_half ? root_bucket_b : root_bucket_a);
            wdata_d = found_in_stash ? inv_bucket_t'('0) : remove_row;
            drain_d = 1'b1;
            slot_rule_d = found_rule;
            state_d = ST_REMOVE;
          end
        end else begin
          if (!exists) begin
            status_d = ST_NOT_FOUND;
            state_d  = ST_DONE;
          end else begin
            rule_valid_d = 1'b1;
            rule_op_d    = '{kind: RULE_TIMEOUT, rule_id: found_rule, timeout: cmd_i.timeout};
            state_d      = ST_RULE_WAIT;
          end
        end
      end

      ST_SEARCH: begin
        if (search_issue) begin
          req_d = 1'b1;
          op_d = '{
              kind: SLOT_READ,
              search: 1'b1,
              level: search_level,
              pair: search_pair,
              node_valid: search_node_valid,
              row_a: search_row_a,
              row_b: search_row_b,
              stash: '0
          };
        end
        if (search_done) begin
          if (search_found) begin
            path_len_d  = search_len;
            path_half_d = search_half;
            path_way_d  = search_way;
            for (int unsigned move = 1; move <= MAX_MOVES; move++) begin
              path_bucket_d[move] = search_bucket[move];
            end
            path_bucket_d[0] = search_half ? root_bucket_b : root_bucket_a;
            step_d = search_len;
            rule_valid_d = 1'b1;
            rule_op_d = '{kind: RULE_PREP, rule_id: cmd_i.rule_id, timeout: cmd_i.timeout};
            req_d = 1'b1;
            op_d = move_read_op(search_half ^ search_len[0], search_bucket[search_len],
                                path_bucket_d[search_len-1'b1]);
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
        if (cap_valid) begin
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
        if (rule_done_q && !write_settling) begin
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
          rule_op_d    = '{kind: RULE_DEACTIVATE, rule_id: found_rule, timeout: '0};
          state_d      = ST_RULE_WAIT;
        end
      end

      ST_RULE_WAIT: begin
        if (rule_done_q && !write_settling) begin
          if (cmd_i.opcode == CMD_EXACT_DELETE) begin
            status_d = ST_OK;
            state_d  = ST_DONE;
          end else begin
            req_d = 1'b1;
            op_d = found_in_stash ? stash_op(found_stash) :
                write_op(found_half, found_half ? root_bucket_b : root_bucket_a);
            wdata_d = found_in_stash ? stash_rewrite_row : rewrite_row;
            act_d = 1'b1;
            slot_rule_d = found_rule;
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
  // Slot pipeline and captures
  // ===========================================================================
  inv_cuckoo_slots #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bank_i          (bank_q),
      .gnt_i           (slot_gnt_i),
      .op_probe_i      (op_q.kind == SLOT_PROBE),
      .op_read_i       (op_q.kind == SLOT_READ),
      .op_write_a_i    (op_q.kind == SLOT_WRITE_A),
      .op_write_b_i    (op_q.kind == SLOT_WRITE_B),
      .op_stash_i      (op_q.kind == SLOT_STASH),
      .op_search_i     (op_q.search),
      .op_level_i      (op_q.level),
      .op_pair_i       (op_q.pair),
      .op_node_valid_i (op_q.node_valid),
      .op_row_a_i      (op_q.row_a),
      .op_row_b_i      (op_q.row_b),
      .op_stash_idx_i  (op_q.stash),
      .probe_o         (probe_o),
      .acc_read_o      (acc_read_o),
      .acc_write_a_o   (acc_write_a_o),
      .acc_write_b_o   (acc_write_b_o),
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
      .cap_bucket_o    (cap_bucket),
      .busy_o          (slots_busy),
      .write_settling_o(write_settling),
      .write_pending_o (write_in_flight)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign cmd_done_o      = (state_q == ST_DONE);
  assign cmd_status_o    = status_q;
  assign cmd_data_o      = '0;
  assign slot_req_o      = req_q;
  assign slot_act_o      = act_q;
  assign slot_rule_o     = slot_rule_q;
  assign slot_drain_o    = drain_q;
  assign rule_op_valid_o = rule_valid_q;
  assign rule_op_o       = rule_op_q;

  assign prof_set_o      = prof_set;
  assign prof_bank_o     = cmd_i.bank;
  assign prof_o          = cmd_i.profile;

  assign acc_wdata_o     = wdata_q;
  assign stash_wdata_o   = wdata_q[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(cuckoo_banks_in_range, (NUM_BANKS >= 2) && (NUM_BANKS <= MAX_BANKS))
  `INV_ASSERT_INIT(cuckoo_rule_ids_fit, RULE_IDS <= (1 << RULE_ID_W))

  `INV_ASSERT(cuckoo_grant_requested, slot_gnt_i |-> slot_req_o)
  `INV_ASSERT(cuckoo_op_held, (slot_req_o && !slot_gnt_i) |=> ($stable(op_q) && slot_req_o))
  `INV_ASSERT(cuckoo_rule_done_requested, rule_op_done_i |-> rule_op_valid_o)
  `INV_ASSERT(cuckoo_rule_op_held, (rule_op_valid_o && !rule_op_done_i) |=> $stable(rule_op_o))
  `INV_ASSERT(cuckoo_cmd_held, (cmd_valid_i && !cmd_done_o) |=> (cmd_valid_i && $stable(cmd_i)))
  `INV_ASSERT(cuckoo_no_cmd_before_ready, cmd_valid_i |-> ready_i)
  `INV_ASSERT(cuckoo_wdata_held, write_in_flight |-> $stable(wdata_q))
  `INV_ASSERT(cuckoo_one_location, (state_q == ST_DECIDE) |-> $onehot0(match))
  `INV_ASSERT(cuckoo_prep_before_commit,
              (slot_gnt_i && slot_act_o && (cmd_i.opcode == CMD_EXACT_INSERT)) |-> rule_done_q)
  `INV_ASSERT_NEVER(cuckoo_request_after_done, cmd_done_o && slot_req_o)

`ifndef SYNTHESIS
  // copy before invalidate: a move or the commit only overwrites the entry
  // that the step before has already copied to its other bucket
  inv_exact_entry_t moved_entry_q;
  logic             move_build;
  logic             commit_build;

  assign move_build   = (state_q == ST_MOVE_WAIT) && cap_valid;
  assign commit_build = (state_q == ST_PREP_WAIT) && rule_done_q && !write_settling && !to_stash_q;

  always_ff @(posedge clk_i) begin
    if (move_build) begin
      moved_entry_q <= cap_row[!move_half][path_way_q[step_q-1'b1]];
    end
  end

  `INV_ASSERT(
      cuckoo_last_move_into_free,
      (move_build && (step_q == path_len_q)) |-> !cap_row[move_half][path_way_q[step_q]].valid)
  `INV_ASSERT(
      cuckoo_move_over_copy,
      (move_build && (step_q != path_len_q)) |-> (cap_row[move_half][path_way_q[step_q]] == moved_entry_q))
  `INV_ASSERT(
      cuckoo_commit_over_copy,
      (commit_build && (path_len_q != '0)) |-> (cap_row[path_half_q][path_way_q[0]] == moved_entry_q))
  `INV_ASSERT(cuckoo_commit_into_free,
              (commit_build && (path_len_q == '0)) |-> !cap_row[path_half_q][path_way_q[0]].valid)
`endif
  `INV_ASSERT_NEVER(cuckoo_count_overflow,
                    count_inc && (32'(count_q[bank_q]) >= BANK_ENTRIES + STASH_ENTRIES))
  `INV_ASSERT_NEVER(cuckoo_count_underflow, count_dec && (count_q[bank_q] == '0))

endmodule
