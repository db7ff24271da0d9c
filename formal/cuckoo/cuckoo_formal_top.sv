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
// seed is free as well.
//
// With FREE_START clear the run starts from reset with empty tables. With
// FREE_START set there is no reset. The run starts with the engine idle and
// each bank holding any table image that a bank can reach: every valid entry
// in its own bucket of its half or in the stash, no key twice, and the
// engine's entry count equal to the valid entries. The tracked key may
// already be installed in it. The same image conditions are asserted
// whenever the engine is idle again, so every command is covered from every
// reachable idle state if the depth exceeds the longest command.
module cuckoo_formal_top
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BANKS    = 2,
    parameter  int unsigned BANK_ENTRIES = 16,
    parameter  bit          FREE_START   = 1'b0,
    parameter  int unsigned KEY_BITS     = 16,
    localparam int unsigned RULE_IDS     = 16,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned BANK_SEL_W   = $clog2(NUM_BANKS),
    localparam int unsigned SLOTS        = 2 * ROWS * WAYS + STASH_ENTRIES,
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
  logic                          cmd_valid_q = 1'b0;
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

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_done) begin
      cmd_valid_q <= 1'b0;
    end else if (!cmd_valid_q && cmd_start_i && ready) begin
      cmd_valid_q <= 1'b1;
    end
  end

  inv_key_t lookup_key;

  assign lookup_key = inv_key_t'(key_i);

  always @(posedge clk_i) begin
    if (!cmd_valid_q) begin
      cmd_q     <= cmd_i;
      cmd_q.key <= inv_key_t'(cmd_key_i);
    end
  end

  // ===========================================================================
  // Interface rules
  // ===========================================================================
  always @(*) begin
    assume (!key_valid_i || ready);
    assume (!slot_gnt_i || (slot_req && !key_valid_i));
    assume (!rule_op_done_i || rule_op_valid);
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
  // Slots 0 to 4*ROWS-1 are half A, then half B, then the stash. Hashes and
  // key compares use the low KEY_BITS only, as the bits above must be zero.
  inv_exact_entry_t [NUM_BANKS-1:0][SLOTS-1:0] entry;
  logic             [NUM_BANKS-1:0]            image_ok;
  logic             [NUM_BANKS-1:0]            count_ok;
  logic                                        tracked_ok;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_image
    inv_bucket_t [ROWS-1:0] half_a;
    inv_bucket_t [ROWS-1:0] half_b;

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

    always @(*) begin
      image_ok[bank] = 1'b1;
      valid_count    = '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        valid_count = valid_count + COUNT_W'(entry[bank][slot].valid);
      end
      for (int unsigned slot = 0; slot < 2 * ROWS * WAYS; slot++) begin
        logic [31:0] hash;
        logic [ROW_BITS-1:0] home;
        hash = crc32c_key(seed, inv_key_t'(entry[bank][slot].key[KEY_BITS-1:0]));
        if (slot < ROWS * WAYS) begin
          home = ROW_BITS'(bucket_a(hash, ROW_BITS));
        end else begin
          home = ROW_BITS'(bucket_b(hash, ROW_BITS));
        end
        if (entry[bank][slot].valid && (32'(home) != ((slot / WAYS) % ROWS))) begin
          image_ok[bank] = 1'b0;
        end
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (entry[bank][slot].valid && ((entry[bank][slot].key >> KEY_BITS) != '0)) begin
          image_ok[bank] = 1'b0;
        end
      end
      for (int unsigned left = 0; left < SLOTS; left++) begin
        for (int unsigned right = left + 1; right < SLOTS; right++) begin
          if (entry[bank][left].valid && entry[bank][right].valid
              && (entry[bank][left].key[KEY_BITS-1:0] == entry[bank][right].key[KEY_BITS-1:0])) begin
            image_ok[bank] = 1'b0;
          end
        end
      end
      count_ok[bank] = (u_dut.u_cuckoo.count_q[bank] == valid_count);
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

  assign engine_idle = (u_dut.u_cuckoo.state_q == 4'd0) && !u_dut.u_cuckoo.req_q
                    && !u_dut.u_cuckoo.rule_valid_q && !u_dut.u_cuckoo.slots_busy
                    && !u_dut.u_cuckoo.u_search.active_q && !cmd_valid_q;

  // ===========================================================================
  // Free start
  // ===========================================================================
  always @(*) begin
    if (FREE_START && first_q) begin
      assume (engine_idle);
      assume (ready);
      assume (!u_dut.u_cuckoo.u_search.done_q);
      assume (!u_dut.u_cuckoo.u_search.proc1_q);
      assume (!u_dut.u_cuckoo.u_search.hash1_valid_q);
      assume (!u_dut.u_cuckoo.u_search.hash2_valid_q);
      assume (!u_dut.u_cuckoo.u_slots.cap_valid_q);
      assume (u_check.mask_q == u_dut.u_profile.mask_q);
      assume (u_check.expect_q == '0);
      assume (&image_ok);
      assume (&count_ok);
      assume (tracked_ok);
    end
  end

  always @(posedge clk_i) begin
    if (FREE_START && !first_q && engine_idle) begin
      assert (&image_ok);
      assert (&count_ok);
      assert (tracked_ok);
    end
  end

endmodule
