// =============================================================================
// exact_path_model_pkg.sv : reference model of the exact-match path
// =============================================================================

package exact_path_model_pkg;

  import inv_pkg::*;

  typedef struct packed {
    bit [RULE_ID_W-1:0] rule_id;
    bit [PRIO_W-1:0]    prio;
  } rule_t;

  // outcome a command may have, given the rule set before it
  typedef struct {
    inv_status_e status;
    bit          full_allowed;
    rule_t       stored;
  } expect_t;

  // ===========================================================================
  // Key mask and hash, as the specification defines them
  // ===========================================================================
  // Field spans by field number, from the key layout table. The model keeps
  // its own copy so that a fault in the shared mask or CRC is not mirrored.
  localparam int unsigned FIELD_HI[15] = '{
      511, 471, 423, 375, 359, 347, 344, 216, 88, 80, 54, 38, 22, 495, 74
  };
  localparam int unsigned FIELD_LO[15] = '{
      496, 424, 376, 360, 348, 345, 217, 89, 81, 75, 39, 23, 15, 472, 55
  };
  localparam int unsigned FIELD_IP_SRC = 6;
  localparam int unsigned FIELD_IP_DST = 7;
  localparam int unsigned ADDRESS_BITS = 128;
  localparam int unsigned LONGEST_PREFIX = 128;
  localparam logic [31:0] MODEL_POLY = 32'h82F6_3B78;

  function automatic inv_key_t model_mask(input inv_profile_t prof);
    /* verilator no_inline_task */
    inv_key_t    mask;
    int unsigned prefix;
    mask = '0;
    for (int field = 0; field < 15; field++) begin
      if (prof.field_en[field]) begin
        for (int unsigned bit_idx = FIELD_LO[field]; bit_idx <= FIELD_HI[field]; bit_idx++) begin
          mask[bit_idx] = 1'b1;
        end
      end
    end
    for (int field = FIELD_IP_SRC; field <= FIELD_IP_DST; field++) begin
      prefix = (field == FIELD_IP_SRC) ? prof.src_prefix : prof.dst_prefix;
      for (int unsigned lead = prefix; lead < ADDRESS_BITS; lead++) begin
        mask[FIELD_HI[field]-lead] = 1'b0;
      end
    end
    return mask;
  endfunction

  // bit-serial CRC-32C, key bit 511 first, no final inversion
  function automatic logic [31:0] model_crc(input logic [31:0] seed, input inv_key_t key);
    logic [31:0] crc;
    crc = seed;
    for (int index = KEY_W - 1; index >= 0; index--) begin
      crc = (crc[0] ^ key[index]) ? ((crc >> 1) ^ MODEL_POLY) : (crc >> 1);
    end
    return crc;
  endfunction

  // ===========================================================================
  // Rule set of every bank, by masked key
  // ===========================================================================
  // l4_dst and l4_src, the 32 bits above the flags
  localparam int unsigned FREE_LSB = 23;

  class exact_model;
    int unsigned  banks;
    int unsigned  entries;
    int unsigned  rule_ids;
    int unsigned  row_bits;
    inv_profile_t profile  [MAX_BANKS];
    rule_t        rules    [MAX_BANKS]               [inv_key_t];
    // keys per bucket, by the bucket they hash to (not where they sit)
    int unsigned  in_a     [MAX_BANKS][int unsigned];
    int unsigned  in_b     [MAX_BANKS][int unsigned];

    function new(int unsigned num_banks, int unsigned bank_entries, int unsigned tcam_entries);
      banks    = num_banks;
      entries  = bank_entries;
      rule_ids = num_banks * bank_entries + tcam_entries;
      row_bits = $clog2(bank_entries / 8);
      reset();
    endfunction

    function void reset();
      for (int bank = 0; bank < MAX_BANKS; bank++) begin
        profile[bank] = '0;
        rules[bank].delete();
        in_a[bank].delete();
        in_b[bank].delete();
      end
    endfunction

    function inv_key_t masked(int bank, inv_key_t key);
      return key & model_mask(profile[bank]);
    endfunction

    function int unsigned row_a(int bank, inv_key_t masked_key);
      return model_crc(profile[bank].seed, masked_key) & ((1 << row_bits) - 1);
    endfunction

    function int unsigned row_b(int bank, inv_key_t masked_key);
      return (model_crc(profile[bank].seed, masked_key) >> 16) & ((1 << row_bits) - 1);
    endfunction

    function int unsigned count(int bank);
      return rules[bank].num();
    endfunction

    function inv_bank_hit_t lookup(int bank, inv_key_t key);
      inv_bank_hit_t hit;
      inv_key_t      key_masked;
      hit        = '0;
      key_masked = masked(bank, key);
      if (rules[bank].exists(key_masked)) begin
        hit.hit     = 1'b1;
        hit.rule_id = rules[bank][key_masked].rule_id;
        hit.prio    = rules[bank][key_masked].prio;
      end
      return hit;
    endfunction

    // a bucket that fewer than four keys hash to always has a free way
    function bit surely_fits(int bank, inv_key_t key_masked);
      int unsigned bucket_a_keys;
      int unsigned bucket_b_keys;
      int unsigned row_of_a;
      int unsigned row_of_b;
      row_of_a      = row_a(bank, key_masked);
      row_of_b      = row_b(bank, key_masked);
      bucket_a_keys = in_a[bank].exists(row_of_a) ? in_a[bank][row_of_a] : 0;
      bucket_b_keys = in_b[bank].exists(row_of_b) ? in_b[bank][row_of_b] : 0;
      return (bucket_a_keys < WAYS) || (bucket_b_keys < WAYS);
    endfunction

    function expect_t predict(inv_cmd_t cmd);
      expect_t  result;
      int       bank;
      inv_key_t key_masked;
      result.status       = ST_OK;
      result.full_allowed = 1'b0;
      result.stored       = '0;
      bank                = int'(cmd.bank);
      if (!(cmd.opcode inside {CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY,
                               CMD_PROFILE_SET})) begin
        result.status = ST_BAD_ARG;
        return result;
      end
      if (cmd.bank >= banks) begin
        result.status = ST_BAD_ARG;
        return result;
      end
      if (cmd.opcode == CMD_PROFILE_SET) begin
        if ((cmd.profile.src_prefix > LONGEST_PREFIX)
            || (cmd.profile.dst_prefix > LONGEST_PREFIX)) begin
          result.status = ST_BAD_ARG;
        end else if (count(bank) != 0) begin
          result.status = ST_BUSY;
        end
        return result;
      end
      if ((cmd.opcode == CMD_EXACT_INSERT) && (cmd.rule_id >= rule_ids)) begin
        result.status = ST_BAD_ARG;
        return result;
      end
      key_masked = masked(bank, cmd.key);
      if (rules[bank].exists(key_masked)) begin
        result.stored = rules[bank][key_masked];
        result.status = (cmd.opcode == CMD_EXACT_INSERT) ? ST_EXISTS : ST_OK;
      end else if (cmd.opcode == CMD_EXACT_INSERT) begin
        result.full_allowed = !surely_fits(bank, key_masked);
      end else begin
        result.status = ST_NOT_FOUND;
      end
      return result;
    endfunction

    // ===========================================================================
    // Commit points
    // ===========================================================================
    function void insert(int bank, inv_key_t key, rule_t rule);
      inv_key_t    key_masked;
      int unsigned row_of_a;
      int unsigned row_of_b;
      key_masked              = masked(bank, key);
      row_of_a                = row_a(bank, key_masked);
      row_of_b                = row_b(bank, key_masked);
      rules[bank][key_masked] = rule;
      in_a[bank][row_of_a]    = (in_a[bank].exists(row_of_a) ? in_a[bank][row_of_a] : 0) + 1;
      in_b[bank][row_of_b]    = (in_b[bank].exists(row_of_b) ? in_b[bank][row_of_b] : 0) + 1;
    endfunction

    function void remove(int bank, inv_key_t key);
      inv_key_t    key_masked;
      int unsigned row_of_a;
      int unsigned row_of_b;
      key_masked = masked(bank, key);
      row_of_a   = row_a(bank, key_masked);
      row_of_b   = row_b(bank, key_masked);
      rules[bank].delete(key_masked);
      in_a[bank][row_of_a]--;
      in_b[bank][row_of_b]--;
    endfunction

    function void modify(int bank, inv_key_t key, bit [PRIO_W-1:0] prio);
      inv_key_t key_masked;
      key_masked                   = masked(bank, key);
      rules[bank][key_masked].prio = prio;
    endfunction

    function void set_profile(int bank, inv_profile_t value);
      profile[bank] = value;
    endfunction

    // ===========================================================================
    // Keys with a chosen hash
    // ===========================================================================
    // The CRC is affine in the key, so the 32 key bits of l4_src and l4_dst can
    // be solved for any target hash. The profile must enable both fields.
    function inv_key_t key_with_hash(int bank, inv_key_t base, bit [31:0] target);
      inv_key_t key;
      logic [31:0] columns[32];
      bit [31:0] origin;
      key               = masked(bank, base);
      key[FREE_LSB+:32] = '0;
      origin            = model_crc(profile[bank].seed, key);
      for (int col = 0; col < 32; col++) begin
        inv_key_t probe;
        probe               = key;
        probe[FREE_LSB+col] = 1'b1;
        columns[col]        = model_crc(profile[bank].seed, probe) ^ origin;
      end
      key[FREE_LSB+:32] = inv_gf2_pkg::solve_gf2(columns, target ^ origin);
      return key;
    endfunction
  endclass

endpackage
