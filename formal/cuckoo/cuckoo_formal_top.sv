// =============================================================================
// cuckoo_formal_top.sv : reduced exact path with a free environment
// =============================================================================

// Keys, commands, slot grants and rule-op completions are free inputs. The
// environment keeps only the interface rules of the exact path: no key or
// command before ready, a command held until its completion, a slot granted
// only while requested and only in a keyless cycle, and a rule op completed
// only while requested.
//
// Keys carry KEY_BITS free low bits and zeros above, in lookups, in
// commands and in the starting table images. This keeps the hash logic
// small. The bucket choice still ranges over every pattern, because the
// seed is free, or with FIXED_SEED zero, which only renames the rows.
//
// With FREE_START clear the run starts from reset with empty tables. With
// FREE_START set there is no reset. The run starts with the engine idle and
// each bank holding any table image that a bank can reach: every valid entry
// in its own bucket of its half or in the stash, no key twice, and the
// engine's entry count equal to the valid entries. The tracked key may
// already be installed in it. The same image conditions are asserted
// whenever the engine is idle again, so every command is covered from every
// reachable idle state if the depth exceeds the longest command.
//
// With CUT_SEARCH set the kick search is cut out of the design by the .sby
// script and its outputs are free. The search issues no reads, and it hands
// over at any time either a failure or a path that is valid against the
// table: every source entry valid and hashing to the next bucket in the
// other half, a free last way, no bucket twice in one half, one to four
// moves. The search itself is checked by formal/cuckoo_search and by
// search_path_check.
//
// CHAIN_START starts the run later, at the read of a move of a chain of two
// to four moves, once every earlier move has been copied and its write has
// settled, and the slot pipeline is idle. The path registers and the table
// image are free but must be those of such a point: the image is reachable
// except that the entry to be overwritten next also sits where the last move
// copied it, and the moves still to come form a valid path. The held insert
// is absent from the image and the rule op has completed. LAST_MOVE starts
// it at the last move only, and LOOKUP_FROM and LOOKUP_TO bound the cycles
// in which a lookup may be issued.
//
// IDLE_CHECK clear drops the idle assertions, NO_KEYS drops the lookups, and
// a nonzero REACH replaces the properties by one reach assertion that is
// expected to fail.
//
// The kick tasks narrow the run further. ONE_BANK sends every command to
// bank 0, STASH_OPEN leaves that many stash entries to the run (the script
// fills the rest with keys outside the run), TRACKED_ONLY and ONE_LOOKUP
// allow one lookup, of the tracked key, and ONE_COMMAND one command, taken
// in the first cycle. MID_START starts that command as an insert whose
// probe found both buckets full and the key absent, with the engine waiting
// for the search, and EAGER gives every grant, rule-op completion and the
// search handover as early as the port rules allow.
module cuckoo_formal_top
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = 2,
    parameter  int unsigned BANK_ENTRIES = 16,
    parameter  bit          FREE_START   = 1'b0,
    parameter  bit          CUT_SEARCH   = 1'b0,
    parameter  int unsigned REACH        = 0,
    parameter  bit          FIXED_SEED   = 1'b0,
    parameter  bit          IDLE_CHECK   = 1'b1,
    parameter  bit          NO_KEYS      = 1'b0,
    parameter  int unsigned KEY_BITS     = 16,
    parameter  int unsigned RULE_IDS     = 16,
    parameter  bit          ONE_BANK     = 1'b0,
    parameter  int unsigned STASH_OPEN   = STASH_ENTRIES,
    parameter  bit          TRACKED_ONLY = 1'b0,
    parameter  bit          ONE_COMMAND  = 1'b0,
    parameter  bit          ONE_LOOKUP   = 1'b0,
    parameter  bit          MID_START    = 1'b0,
    parameter  bit          EAGER        = 1'b0,
    parameter  bit          CHAIN_START  = 1'b0,
    parameter  int unsigned LOOKUP_FROM  = 0,
    parameter  int unsigned LOOKUP_TO    = 31,
    parameter  bit          LAST_MOVE    = 1'b0,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS),
    localparam int unsigned SLOTS        = 2 * ROWS * WAYS + STASH_ENTRIES,
    localparam int unsigned OPEN_SLOTS   = 2 * ROWS * WAYS + STASH_OPEN,
    localparam int unsigned COUNT_W      = $clog2(BANK_ENTRIES + STASH_ENTRIES + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                key_valid_i,
    input logic [KEY_BITS-1:0] key_i,
    input logic                cmd_start_i,
    input inv_cmd_t            cmd_i,
    input logic [KEY_BITS-1:0] cmd_key_i,
    input logic                slot_gnt_i,
    input logic                rule_op_done_i
);

  // ===========================================================================
  // Reset and first cycle
  // ===========================================================================
  logic first_q = 1'b1;

  always @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    if (FREE_START) begin
      assume (rst_ni);
    end else begin
      assume (rst_ni == !first_q);
    end
  end

  // ===========================================================================
  // Held command
  // ===========================================================================
  logic                          ready;
  logic                          cmd_valid_q = MID_START || CHAIN_START;
  inv_cmd_t                      cmd_q;
  logic                          cmd_done;
  inv_status_e                   cmd_status;
  logic          [    CNT_W-1:0] cmd_data;
  inv_bank_hit_t [NUM_BANKS-1:0] hit;
  logic                          slot_req;
  logic                          slot_act;
  logic          [RULE_ID_W-1:0] slot_rule;
  logic                          slot_drain;
  logic                          rule_op_valid;
  inv_rule_op_t                  rule_op;

  logic cmd_taken_q = MID_START || CHAIN_START;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_done) begin
      cmd_valid_q <= 1'b0;
    end else if (!cmd_valid_q && cmd_start_i && ready && !(ONE_COMMAND && cmd_taken_q)) begin
      cmd_valid_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (cmd_valid_q) begin
      cmd_taken_q <= 1'b1;
    end
  end

  logic key_taken_q = 1'b0;
  logic [4:0] cycle_q = '0;

  always @(posedge clk_i) begin
    if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (key_valid_i) begin
      key_taken_q <= 1'b1;
    end
  end

  inv_key_t lookup_key;

  assign lookup_key = inv_key_t'(key_i);

  // only the low key bits are held, so the bits above are zero by structure
  inv_cmd_t                cmd_held_q;
  logic     [KEY_BITS-1:0] cmd_key_q;

  always @(posedge clk_i) begin
    if (!cmd_valid_q) begin
      cmd_held_q <= cmd_i;
      cmd_key_q  <= cmd_key_i;
    end
  end

  // The CRC is linear, so a seed only adds a constant to each bucket index
  // and renames the rows of a half. FIXED_SEED sets every seed to zero.
  always @(*) begin
    cmd_q     = cmd_held_q;
    cmd_q.key = inv_key_t'(cmd_key_q);
    if (FIXED_SEED) begin
      cmd_q.profile.seed = '0;
    end
    if (ONE_BANK) begin
      cmd_q.bank = '0;
    end
  end

  // ===========================================================================
  // Interface rules
  // ===========================================================================
  always @(*) begin
    assume (!(ONE_COMMAND && first_q && !cmd_start_i));
    assume (!key_valid_i || ready);
    assume (!(NO_KEYS && key_valid_i));
    assume (!(ONE_LOOKUP && key_taken_q && key_valid_i));
    assume (!(key_valid_i && ((32'(cycle_q) < LOOKUP_FROM) || (32'(cycle_q) > LOOKUP_TO))));
    assume (!(TRACKED_ONLY && key_valid_i && (key_i != u_check.free_key[KEY_BITS-1:0])));
    assume (!slot_gnt_i || (slot_req && !key_valid_i));
    assume (!rule_op_done_i || rule_op_valid);
    assume (!(EAGER && (slot_gnt_i != (slot_req && !key_valid_i))));
    assume (!(EAGER && (rule_op_done_i != rule_op_valid)));
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  inv_exact_path #(
      .NUM_BANKS   (NUM_BANKS),
      .BANK_ENTRIES(BANK_ENTRIES),
      .RULE_IDS    (RULE_IDS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (ready),
      .key_valid_i    (key_valid_i),
      .key_i          (lookup_key),
      .hit_o          (hit),
      .cmd_valid_i    (cmd_valid_q),
      .cmd_i          (cmd_q),
      .cmd_done_o     (cmd_done),
      .cmd_status_o   (cmd_status),
      .cmd_data_o     (cmd_data),
      .slot_req_o     (slot_req),
      .slot_gnt_i     (slot_gnt_i),
      .slot_act_o     (slot_act),
      .slot_rule_o    (slot_rule),
      .slot_drain_o   (slot_drain),
      .rule_op_valid_o(rule_op_valid),
      .rule_op_o      (rule_op),
      .rule_op_done_i (rule_op_done_i)
  );

  relocation_check #(
      .NUM_BANKS(NUM_BANKS),
      .TRACKERS (1)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .key_valid_i (key_valid_i),
      .key_i       (lookup_key),
      .hit_i       (hit),
      .cmd_valid_i (cmd_valid_q),
      .cmd_i       (cmd_q),
      .cmd_done_i  (cmd_done),
      .cmd_status_i(cmd_status)
  );

  // ===========================================================================
  // Table images
  // ===========================================================================
  localparam int unsigned MAX_MOVES = 4;
  localparam int unsigned WAY_W     = $clog2(WAYS);

  // Slots 0 to 4*ROWS-1 are half A, then half B, then the stash. Hashes and
  // key compares use the low KEY_BITS only, as the bits above must be zero.
  // The zero bits only advance the seed, so each bank's seed is carried over
  // them once (lead) and every key hash starts from there.
  function automatic logic [31:0] zero_lead(input logic [31:0] seed);
    logic [31:0] crc;
    crc = seed;
    for (int index = KEY_W - 1; index >= int'(KEY_BITS); index--) begin
      crc = crc32c_step(crc, 1'b0);
    end
    return crc;
  endfunction

  function automatic logic [31:0] key_hash(input logic [31:0] start, input logic [KEY_BITS-1:0] key);
    logic [31:0] crc;
    crc = start;
    for (int index = KEY_BITS - 1; index >= 0; index--) begin
      crc = crc32c_step(crc, key[index]);
    end
    return crc;
  endfunction
  inv_exact_entry_t [NUM_BANKS-1:0][SLOTS-1:0] entry;
  logic                                        copy_allowed;
  logic                                        [31:0] copy_slot;
  logic             [NUM_BANKS-1:0][     31:0] lead;
  logic             [NUM_BANKS-1:0]            image_ok;
  logic             [NUM_BANKS-1:0]            count_ok;
  logic                                        tracked_ok;
  logic                                        mask_ok;
  logic             [NUM_BANKS-1:0]            control_ok;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_image
    inv_bucket_t [ROWS-1:0] half_a;
    inv_bucket_t [ROWS-1:0] half_b;

    // table enables registered a cycle ahead agree with the free start
    assign control_ok[bank] = u_dut.g_bank[bank].u_exact.table_control_ok;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign half_a[row] = inv_bucket_t'(u_dut.g_bank[bank].u_exact.u_table_a.g_flops.mem_q[row]);
      assign half_b[row] = inv_bucket_t'(u_dut.g_bank[bank].u_exact.u_table_b.g_flops.mem_q[row]);
      for (genvar way = 0; way < WAYS; way++) begin : g_way
        assign entry[bank][row*WAYS+way]        = half_a[row][way];
        assign entry[bank][(ROWS+row)*WAYS+way] = half_b[row][way];
      end
    end

    for (genvar stash = 0; stash < STASH_ENTRIES; stash++) begin : g_stash
      assign entry[bank][2*ROWS*WAYS+stash] = u_dut.g_bank[bank].u_exact.stash_q[stash];
    end

    logic [       31:0] seed;
    logic [COUNT_W-1:0] valid_count;

    assign seed = u_dut.u_profile.seed_q[bank];
    assign lead[bank] = zero_lead(seed);

    always @(*) begin
      image_ok[bank] = 1'b1;
      valid_count    = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        valid_count = valid_count + COUNT_W'(entry[bank][slot].valid);
      end
      for (int unsigned slot = 0; slot < 2 * ROWS * WAYS; slot++) begin
        logic [31:0] hash;
        logic [ROW_BITS-1:0] home;
        hash = key_hash(lead[bank], entry[bank][slot].key[KEY_BITS-1:0]);
        if (slot < ROWS * WAYS) begin
          home = ROW_BITS'(bucket_a(hash, ROW_BITS));
        end else begin
          home = ROW_BITS'(bucket_b(hash, ROW_BITS));
        end
        if (entry[bank][slot].valid && (32'(home) != ((slot / WAYS) % ROWS))) begin
          image_ok[bank] = 1'b0;
        end
      end
      for (int unsigned slot = 0; slot < OPEN_SLOTS; slot++) begin
        if (entry[bank][slot].valid && ((entry[bank][slot].key >> KEY_BITS) != '0)) begin
          image_ok[bank] = 1'b0;
        end
      end
      for (int unsigned left = 0; left < OPEN_SLOTS; left++) begin
        for (int unsigned right = left + 1; right < OPEN_SLOTS; right++) begin
          if (!(copy_allowed && (bank == 0) && ((left == copy_slot) || (right == copy_slot)))
              && entry[bank][left].valid && entry[bank][right].valid
              && (entry[bank][left].key[KEY_BITS-1:0] == entry[bank][right].key[KEY_BITS-1:0])) begin
            image_ok[bank] = 1'b0;
          end
        end
      end
      count_ok[bank] = (u_dut.u_cuckoo.u_seq.count_q[bank] == valid_count);
    end
  end

  // the checker follows the profile masks in the bits that keys use
  always @(*) begin
    mask_ok = 1'b1;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (u_check.mask_q[bank][KEY_BITS-1:0] != u_dut.u_profile.mask_q[bank][KEY_BITS-1:0]) begin
        mask_ok = 1'b0;
      end
    end
  end

  // an installed tracked key sits in its bank with its rule
  always @(*) begin
    tracked_ok = 1'b0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if ((BANK_SEL_W'(bank) == u_check.free_bank) && entry[bank][slot].valid
            && (entry[bank][slot].key == u_check.free_key)
            && (entry[bank][slot].rule_id == u_check.free_rule)) begin
          tracked_ok = 1'b1;
        end
      end
    end
    if (!u_check.installed_q[0]) begin
      tracked_ok = 1'b1;
    end
  end

  // ===========================================================================
  // Idle engine
  // ===========================================================================
  logic engine_idle;

  logic search_active;

  if (CUT_SEARCH) begin : g_cut_idle
    assign search_active = 1'b0;
  end else begin : g_search_idle
    assign search_active = u_dut.u_cuckoo.u_search.active_q;
  end

  assign engine_idle = (u_dut.u_cuckoo.u_seq.state_q == 4'd0) && !u_dut.u_cuckoo.u_seq.req_q
                    && !u_dut.u_cuckoo.u_seq.rule_valid_q && !u_dut.u_cuckoo.slots_busy
                    && !search_active && !cmd_valid_q;

  // ===========================================================================
  // Free start
  // ===========================================================================
  always @(*) begin
    if (FREE_START && first_q) begin
      assume (MID_START || CHAIN_START || engine_idle);
      assume (ready);
      assume (!u_dut.u_cuckoo.u_slots.cap_valid_q);
      assume (&control_ok);
      assume (mask_ok);
      assume (u_check.expect_q == '0);
      assume (&image_ok);
      assume (CHAIN_START || (&count_ok));
      assume (tracked_ok);
    end
  end

  // An insert whose probe found both buckets full and the key absent, with
  // the engine waiting for the kick search. The engine registers of that
  // point are assumed here, its state by initial value in the script.
  if (MID_START) begin : g_mid_start
    inv_key_t               probe_key;
    logic     [ 31:0]       probe_hash;
    logic     [ROW_BITS-1:0] probe_home_a;
    logic     [ROW_BITS-1:0] probe_home_b;
    logic                   probe_absent;
    logic                   roots_full;

    assign probe_key    = cmd_q.key & u_dut.u_profile.mask_q[0];
    assign probe_hash   = key_hash(lead[0], probe_key[KEY_BITS-1:0]);
    assign probe_home_a = ROW_BITS'(bucket_a(probe_hash, ROW_BITS));
    assign probe_home_b = ROW_BITS'(bucket_b(probe_hash, ROW_BITS));

    always @(*) begin
      probe_absent = 1'b1;
      for (int unsigned slot = 0; slot < OPEN_SLOTS; slot++) begin
        if (entry[0][slot].valid && (entry[0][slot].key[KEY_BITS-1:0] == probe_key[KEY_BITS-1:0])) begin
          probe_absent = 1'b0;
        end
      end
      roots_full = 1'b1;
      for (int unsigned way = 0; way < WAYS; way++) begin
        roots_full = roots_full && g_image[0].half_a[probe_home_a][way].valid
                  && g_image[0].half_b[probe_home_b][way].valid;
      end
    end

    always @(*) begin
      if (first_q) begin
        assume (cmd_q.opcode == CMD_EXACT_INSERT);
        assume (32'(cmd_q.rule_id) < RULE_IDS);
        assume (!u_dut.u_cuckoo.u_seq.req_q);
        assume (!u_dut.u_cuckoo.u_seq.rule_valid_q);
        assume (!u_dut.u_cuckoo.u_seq.to_stash_q);
        assume (!u_dut.u_cuckoo.slots_busy);
        assume (!u_dut.g_bank[0].u_exact.probe_s2_q);
        assume (!u_dut.g_bank[0].u_exact.probe_s3_q);
        assume (probe_absent);
        assume (roots_full);
        assume (u_dut.u_cuckoo.u_slots.probe_key_o == probe_key);
        assume (u_dut.u_cuckoo.root_bucket_a == probe_home_a);
        assume (u_dut.u_cuckoo.root_bucket_b == probe_home_b);
        assume (u_dut.u_cuckoo.cap_row[0] == g_image[0].half_a[probe_home_a]);
        assume (u_dut.u_cuckoo.cap_row[1] == g_image[0].half_b[probe_home_b]);
        assume (u_dut.u_cuckoo.u_slots.match_o == '0);
      end
    end
  end

  // A move read of a chain, requested with the slot pipeline idle. Every
  // earlier move has written its copy, so the entry that the next write
  // overwrites (node step, the source of the last move) also sits at node
  // step + 1. That copy slot alone may repeat a key, and it must hold the
  // same entry. The engine state is set by initial value in the script.
  // The kick tasks and the chain tasks check that the next move capture
  // sees the same conditions one move on, which links each run to the next.
  if (CHAIN_START || (MID_START && CUT_SEARCH)) begin : g_chain
    inv_key_t                                    probe_key;
    logic             [     31:0]                probe_hash;
    logic             [ROW_BITS-1:0]             probe_home_a;
    logic             [ROW_BITS-1:0]             probe_home_b;
    logic                                        probe_absent;
    logic             [      2:0]                step;
    logic             [      2:0]                length;
    logic             [MAX_MOVES:0][ROW_BITS-1:0] node_bucket;
    logic             [MAX_MOVES:0]              node_half;
    logic             [MAX_MOVES:0][  WAY_W-1:0] node_way;
    inv_exact_entry_t [MAX_MOVES:0]              node_entry;
    logic                                        path_ok;
    logic                                        read_ok;

    assign probe_key    = cmd_q.key & u_dut.u_profile.mask_q[0];
    assign probe_hash   = key_hash(lead[0], probe_key[KEY_BITS-1:0]);
    assign probe_home_a = ROW_BITS'(bucket_a(probe_hash, ROW_BITS));
    assign probe_home_b = ROW_BITS'(bucket_b(probe_hash, ROW_BITS));
    assign step         = u_dut.u_cuckoo.u_seq.step_q;
    assign length       = u_dut.u_cuckoo.u_seq.path_len_q;

    always @(*) begin
      for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
        node_bucket[move] = u_dut.u_cuckoo.u_seq.path_bucket_q[move];
        node_half[move]   = u_dut.u_cuckoo.u_seq.path_half_q ^ move[0];
        node_way[move]    = u_dut.u_cuckoo.u_seq.path_way_q[move];
        node_entry[move]  = entry[0][(32'(node_half[move]) * ROWS + 32'(node_bucket[move])) * WAYS
                                     + 32'(node_way[move])];
      end
    end

    // every later move capture sees the image of a move read again
    logic move_capture;

    assign move_capture = (u_dut.u_cuckoo.u_seq.state_q == 4'd7) && u_dut.u_cuckoo.cap_valid;
    assign copy_allowed = CHAIN_START && first_q;
    assign copy_slot    = (32'(node_half[step+1'b1]) * ROWS + 32'(node_bucket[step+1'b1])) * WAYS
                        + 32'(node_way[step+1'b1]);

    always @(*) begin
      probe_absent = 1'b1;
      for (int unsigned slot = 0; slot < OPEN_SLOTS; slot++) begin
        if (entry[0][slot].valid && (entry[0][slot].key[KEY_BITS-1:0] == probe_key[KEY_BITS-1:0])) begin
          probe_absent = 1'b0;
        end
      end
    end

    // moves 1 to step are still to come, move step + 1 has been copied
    always @(*) begin
      path_ok = (length >= 3'd2) && (length <= 3'(MAX_MOVES)) && (step >= 3'd1) && (step < length);
      for (int unsigned move = 0; move < MAX_MOVES; move++) begin
        logic [31:0] hash;
        logic [ROW_BITS-1:0] other;
        hash = key_hash(lead[0], node_entry[move].key[KEY_BITS-1:0]);
        if (node_half[move+1]) begin
          other = ROW_BITS'(bucket_b(hash, ROW_BITS));
        end else begin
          other = ROW_BITS'(bucket_a(hash, ROW_BITS));
        end
        if ((move <= 32'(step)) && (!node_entry[move].valid || (other != node_bucket[move+1]))) begin
          path_ok = 1'b0;
        end
        if ((move == 32'(step)) && (node_entry[move+1] != node_entry[move])) begin
          path_ok = 1'b0;
        end
      end
      for (int unsigned left = 0; left <= MAX_MOVES; left++) begin
        for (int unsigned right = left + 2; right <= MAX_MOVES; right += 2) begin
          if ((right <= 32'(length)) && (node_bucket[left] == node_bucket[right])) begin
            path_ok = 1'b0;
          end
        end
      end
      if (node_bucket[0] != (u_dut.u_cuckoo.u_seq.path_half_q ? probe_home_b : probe_home_a)) begin
        path_ok = 1'b0;
      end
    end

    // the held op reads node step and node step - 1, in opposite halves
    always @(*) begin
      logic half;
      half    = node_half[step];
      read_ok = u_dut.u_cuckoo.u_seq.op_read_o && !u_dut.u_cuckoo.u_seq.op_probe_o
             && !u_dut.u_cuckoo.u_seq.op_write_a_o && !u_dut.u_cuckoo.u_seq.op_write_b_o
             && !u_dut.u_cuckoo.u_seq.op_stash_o && !u_dut.u_cuckoo.u_seq.op_search_o
             && (u_dut.u_cuckoo.u_seq.op_level_o == '0) && (u_dut.u_cuckoo.u_seq.op_pair_o == '0)
             && (u_dut.u_cuckoo.u_seq.op_node_valid_o == '0)
             && (u_dut.u_cuckoo.u_seq.op_stash_idx_o == '0)
             && (u_dut.u_cuckoo.u_seq.op_row_a_o == (half ? node_bucket[step-1'b1] : node_bucket[step]))
             && (u_dut.u_cuckoo.u_seq.op_row_b_o == (half ? node_bucket[step] : node_bucket[step-1'b1]));
    end

    always @(*) begin
      if (CHAIN_START && first_q) begin
        assume (cmd_q.opcode == CMD_EXACT_INSERT);
        assume (32'(cmd_q.rule_id) < RULE_IDS);
        assume (u_dut.u_cuckoo.u_seq.req_q);
        assume (!u_dut.u_cuckoo.u_seq.rule_valid_q);
        assume (u_dut.u_cuckoo.u_seq.rule_done_q);
        assume (!u_dut.u_cuckoo.u_seq.to_stash_q);
        assume (!u_dut.u_cuckoo.u_seq.act_q);
        assume (!u_dut.u_cuckoo.u_seq.drain_q);
        assume (!u_dut.u_cuckoo.slots_busy);
        assume (!u_dut.g_bank[0].u_exact.probe_s2_q);
        assume (!u_dut.g_bank[0].u_exact.probe_s3_q);
        assume (probe_absent);
        assume (path_ok);
        assume (read_ok);
        assume (!LAST_MOVE || (step == 3'd1));
        assume (u_dut.u_cuckoo.u_slots.probe_key_o == probe_key);
        assume (u_dut.u_cuckoo.root_bucket_a == probe_home_a);
        assume (u_dut.u_cuckoo.root_bucket_b == probe_home_b);
      end
    end

    // The table image is taken at the first move read, with the slot
    // pipeline idle. At the capture of the next move the image must differ
    // only in the target way of that first move, which holds the entry of
    // its source way. The image conditions one move on then follow from
    // those at the first read, because the moves use no bucket twice in a
    // half. Only valid bits, low key bits and rule IDs are compared, as the
    // other fields are tied or never compared.
    typedef struct packed {
      logic                valid;
      logic [KEY_BITS-1:0] key;
      logic [RULE_ID_W-1:0] rule_id;
    } slot_image_t;

    function automatic slot_image_t slot_image(input inv_exact_entry_t value);
      return '{valid: value.valid, key: value.key[KEY_BITS-1:0], rule_id: value.rule_id};
    endfunction

    slot_image_t [OPEN_SLOTS-1:0] taken_q;
    logic                         taken_valid_q = 1'b0;
    logic                         take;
    logic        [           2:0] taken_step_q;
    logic        [          31:0] target_slot;
    logic        [          31:0] source_slot;
    logic                         one_move_on;

    // the first move read of a kick task is the one after the handover
    assign take = !taken_valid_q && (CHAIN_START ? first_q
                                   : ((u_dut.u_cuckoo.u_seq.state_q == 4'd6) && (step == length)));

    always @(posedge clk_i) begin
      if (take) begin
        taken_valid_q <= 1'b1;
        taken_step_q  <= step;
        for (int unsigned slot = 0; slot < OPEN_SLOTS; slot++) begin
          taken_q[slot] <= slot_image(entry[0][slot]);
        end
      end
    end

    assign target_slot = (32'(node_half[taken_step_q]) * ROWS + 32'(node_bucket[taken_step_q])) * WAYS
                       + 32'(node_way[taken_step_q]);
    assign source_slot = (32'(node_half[taken_step_q-1'b1]) * ROWS
                          + 32'(node_bucket[taken_step_q-1'b1])) * WAYS
                       + 32'(node_way[taken_step_q-1'b1]);
    assign one_move_on = taken_valid_q && move_capture && (step == taken_step_q - 1'b1);

    // The tracked key is the entry that sits twice at the start, its old copy
    // is overwritten by the first write, and a lookup reads the table after
    // that (5).
    logic tracked_copy_q = 1'b0;
    logic overwritten_q = 1'b0;
    logic overwritten_lookup_q = 1'b0;

    always @(posedge clk_i) begin
      if (CHAIN_START && first_q && u_check.installed_q[0]
          && (node_entry[step].key == u_check.free_key)) begin
        tracked_copy_q <= 1'b1;
      end
      if (u_dut.g_bank[0].u_exact.acc_write_a_i || u_dut.g_bank[0].u_exact.acc_write_b_i) begin
        overwritten_q <= 1'b1;
      end
      if (overwritten_q && u_check.expect_q[LOOKUP_STAGE][0]) begin
        overwritten_lookup_q <= 1'b1;
      end
    end

    always @(posedge clk_i) begin
      if (!first_q && (REACH == 5)) begin
        assert (!(overwritten_lookup_q && u_check.expect_q[EXACT_LAT][0] && (taken_step_q == 3'd2)
                  && (length == 3'd4) && tracked_copy_q));
      end
      if (!first_q && (REACH == 6)) begin
        assert (!one_move_on);
      end
      if (!first_q && (REACH == 7)) begin
        assert (!(cmd_done && (taken_step_q == 3'd1)));
      end
      if (!first_q && (REACH == 0) && one_move_on) begin
        for (int unsigned slot = 0; slot < OPEN_SLOTS; slot++) begin
          if (slot == target_slot) begin
            assert (slot_image(entry[0][slot]) == taken_q[source_slot]);
          end else begin
            assert (slot_image(entry[0][slot]) == taken_q[slot]);
          end
        end
      end
    end
  end else begin : g_no_chain
    assign copy_allowed = 1'b0;
    assign copy_slot    = '0;
  end

  if (!CUT_SEARCH) begin : g_search_start
    always @(*) begin
      if (FREE_START && first_q) begin
        assume (!u_dut.u_cuckoo.u_search.done_q);
        assume (!u_dut.u_cuckoo.u_search.check_valid_q);
        assume (!u_dut.u_cuckoo.u_search.hash1_valid_q);
        assume (!u_dut.u_cuckoo.u_search.hash2_valid_q);
      end
    end
  end

  always @(posedge clk_i) begin
    if (FREE_START && IDLE_CHECK && (REACH == 0) && !first_q && engine_idle) begin
      assert (&image_ok);
      assert (&count_ok);
      assert (tracked_ok);
      assert (mask_ok);
    end
  end

  // ===========================================================================
  // Kick search abstraction
  // ===========================================================================

  if (CUT_SEARCH) begin : g_cut
    logic                                        handover;
    logic                                        path_ok;
    logic             [BANK_SEL_W-1:0]               bank;
    logic             [           2:0]               length;
    logic             [ MAX_MOVES:0][ROW_BITS-1:0] node_bucket;
    logic             [ MAX_MOVES:0]               node_half;
    logic             [ MAX_MOVES:0][   WAY_W-1:0] node_way;
    inv_exact_entry_t [ MAX_MOVES:0]               node_entry;

    assign handover = (u_dut.u_cuckoo.u_seq.state_q == 4'd5) && u_dut.u_cuckoo.search_done
                   && u_dut.u_cuckoo.search_found;
    assign bank     = u_dut.u_cuckoo.u_seq.bank_q;
    assign length   = u_dut.u_cuckoo.search_len;

    always @(*) begin
      node_bucket[0] = u_dut.u_cuckoo.search_half ? u_dut.u_cuckoo.root_bucket_b
                                                  : u_dut.u_cuckoo.root_bucket_a;
      for (int unsigned move = 1; move <= MAX_MOVES; move++) begin
        node_bucket[move] = u_dut.u_cuckoo.search_bucket[move];
      end
      for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
        node_half[move]  = u_dut.u_cuckoo.search_half ^ move[0];
        node_way[move]   = u_dut.u_cuckoo.search_way[move];
        node_entry[move] = entry[bank][(32'(node_half[move]) * ROWS + 32'(node_bucket[move])) * WAYS
                                       + 32'(node_way[move])];
      end
    end

    always @(*) begin
      path_ok = (length >= 3'd1) && (length <= 3'(MAX_MOVES));
      for (int unsigned move = 0; move < MAX_MOVES; move++) begin
        logic [31:0] hash;
        logic [ROW_BITS-1:0] other;
        hash = key_hash(lead[bank], node_entry[move].key[KEY_BITS-1:0]);
        if (node_half[move+1]) begin
          other = ROW_BITS'(bucket_b(hash, ROW_BITS));
        end else begin
          other = ROW_BITS'(bucket_a(hash, ROW_BITS));
        end
        if ((move < 32'(length)) && (!node_entry[move].valid || (other != node_bucket[move+1]))) begin
          path_ok = 1'b0;
        end
      end
      for (int unsigned move = 0; move <= MAX_MOVES; move++) begin
        if ((move == 32'(length)) && node_entry[move].valid) begin
          path_ok = 1'b0;
        end
      end
      for (int unsigned left = 0; left <= MAX_MOVES; left++) begin
        for (int unsigned right = left + 2; right <= MAX_MOVES; right += 2) begin
          if ((right <= 32'(length)) && (node_bucket[left] == node_bucket[right])) begin
            path_ok = 1'b0;
          end
        end
      end
    end

    always @(*) begin
      assume (!u_dut.u_cuckoo.search_read_want);
      assume (!(EAGER && (u_dut.u_cuckoo.u_seq.state_q == 4'd5) && !u_dut.u_cuckoo.search_done));
      if (handover) begin
        assume (path_ok);
      end
    end

    // Reach checks, proved reachable by tasks that expect these assertions
    // to fail: the tracked key is moved along a four-move path and looked up
    // while it is relocated (1), or read by a lookup once its old copy is
    // overwritten, with the result compared (3), or an insert is written to
    // the stash while the tracked key is installed and a later lookup of the
    // tracked key is compared (2).
    logic             move_build;
    inv_exact_entry_t moved_entry;
    logic             insert_done;
    logic             tracked_moved_q = 1'b0;
    logic             moved_lookup_q = 1'b0;
    logic             bank_write;
    logic [1:0]       moved_writes_q = '0;
    logic             relocated_lookup_q = 1'b0;
    logic             stash_written_q = 1'b0;
    logic             stash_lookup_q = 1'b0;

    // a stash insert written while the tracked key is installed, then read
    // by a lookup of the tracked key at the lookup stage
    always @(posedge clk_i) begin
      if (u_dut.g_bank[0].u_exact.stash_write_i && u_dut.u_cuckoo.u_seq.to_stash_q
          && u_check.installed_q[0] && (bank == u_check.free_bank)) begin
        stash_written_q <= 1'b1;
      end
      if (stash_written_q && u_check.expect_q[LOOKUP_STAGE][0]) begin
        stash_lookup_q <= 1'b1;
      end
    end

    assign bank_write = u_dut.g_bank[0].u_exact.acc_write_a_i || u_dut.g_bank[0].u_exact.acc_write_b_i;

    assign move_build  = (u_dut.u_cuckoo.u_seq.state_q == 4'd7) && u_dut.u_cuckoo.cap_valid;
    assign moved_entry = u_dut.u_cuckoo.cap_row[!u_dut.u_cuckoo.u_seq.move_half]
                             [u_dut.u_cuckoo.u_seq.path_way_q[u_dut.u_cuckoo.u_seq.step_q-1'b1]];
    assign insert_done = cmd_done && (cmd_status == ST_OK) && (cmd_q.opcode == CMD_EXACT_INSERT);

    always @(posedge clk_i) begin
      if (engine_idle) begin
        tracked_moved_q    <= 1'b0;
        moved_lookup_q     <= 1'b0;
        moved_writes_q     <= '0;
        relocated_lookup_q <= 1'b0;
      end else begin
        // the copy is the first write after the capture, the overwrite of
        // the old copy the second
        if (tracked_moved_q && bank_write && (moved_writes_q != 2'd2)) begin
          moved_writes_q <= moved_writes_q + 1'b1;
        end
        // a lookup of the tracked key that reads the table after the
        // overwrite, at the lookup stage
        if ((moved_writes_q == 2'd2) && u_check.expect_q[LOOKUP_STAGE][0]) begin
          relocated_lookup_q <= 1'b1;
        end
        if (move_build && u_check.installed_q[0] && (bank == u_check.free_bank)
            && (moved_entry.key == u_check.free_key)) begin
          tracked_moved_q <= 1'b1;
        end
        if (tracked_moved_q && u_check.lookup[0]) begin
          moved_lookup_q <= 1'b1;
        end
      end
    end

    // a chain started at its last move: the commit of a four-move chain,
    // then a compared lookup of the inserted key, which is the tracked key
    // and not installed before (4)
    logic [2:0] start_step_q;
    logic       tracked_new_q;

    always @(posedge clk_i) begin
      if (first_q) begin
        start_step_q  <= u_dut.u_cuckoo.u_seq.step_q;
        tracked_new_q <= !u_check.installed_q[0];
      end
    end

    always @(posedge clk_i) begin
      if (!first_q && (REACH == 1)) begin
        assert (!(insert_done && (u_dut.u_cuckoo.u_seq.path_len_q == 3'd4) && moved_lookup_q));
      end
      if (!first_q && (REACH == 3)) begin
        assert (!(relocated_lookup_q && u_check.expect_q[EXACT_LAT][0]
                  && (u_dut.u_cuckoo.u_seq.path_len_q == 3'd4)));
      end
      if (!first_q && (REACH == 4)) begin
        assert (!(tracked_new_q && u_check.expect_q[EXACT_LAT][0] && (start_step_q == 3'd1)
                  && (u_dut.u_cuckoo.u_seq.path_len_q == 3'd4)));
      end
      if (!first_q && (REACH == 2)) begin
        assert (!(stash_lookup_q && u_check.expect_q[EXACT_LAT][0]));
      end
    end
  end

endmodule
