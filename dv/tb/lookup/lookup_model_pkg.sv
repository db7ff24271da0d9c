// =============================================================================
// lookup_model_pkg.sv : rule tables and resolve, transaction level
// =============================================================================

package lookup_model_pkg;

  import inv_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
    inv_action_t          action;
  } model_result_t;

  typedef struct {
    int unsigned          bank;
    inv_key_t             key;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
    inv_action_t          action;
    logic [TIMEOUT_W-1:0] timeout;
    int unsigned          row_a;
    int unsigned          row_b;
  } exact_rule_t;

  typedef struct {
    inv_key_t             value;
    logic [KEY_W-1:0]     mask;
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
    inv_action_t          action;
    logic [TIMEOUT_W-1:0] timeout;
  } tcam_rule_t;

  function automatic bit is_exact_op(input inv_opcode_e opcode);
    return opcode inside {CMD_EXACT_INSERT, CMD_EXACT_DELETE, CMD_EXACT_MODIFY, CMD_PROFILE_SET};
  endfunction

  function automatic bit is_tcam_op(input inv_opcode_e opcode);
    return opcode inside {CMD_TCAM_WRITE, CMD_TCAM_MODIFY, CMD_TCAM_DELETE};
  endfunction

  // ===========================================================================
  // Bucket hash
  // ===========================================================================
  // l4_dst and l4_src, the 32 bits above the flags
  localparam int unsigned HASH_FREE_LSB = 23;
  localparam int unsigned BUCKET_WAYS = 4;
  localparam int unsigned STASH_SIZE = 8;
  localparam int unsigned PLACES = 2 * BUCKET_WAYS + STASH_SIZE;

  // CRC-32C of a masked key, bit 511 first, as the specification gives it
  function automatic logic [31:0] key_crc(input logic [31:0] seed, input inv_key_t key);
    logic [31:0] crc;
    crc = seed;
    for (int index = KEY_W - 1; index >= 0; index--) begin
      crc = (crc[0] ^ key[index]) ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return crc;
  endfunction

  // The CRC is affine in the key, so the 32 bits of l4_src and l4_dst can be
  // solved for any CRC by elimination over GF(2).
  function automatic inv_key_t key_with_crc(input logic [31:0] seed, input inv_key_t base,
                                            input logic [31:0] target);
    inv_key_t        key;
    logic     [31:0] origin;
    logic     [31:0] columns[32];
    key                    = base;
    key[HASH_FREE_LSB+:32] = '0;
    origin                 = key_crc(seed, key);
    for (int column = 0; column < 32; column++) begin
      inv_key_t probe;
      probe                       = key;
      probe[HASH_FREE_LSB+column] = 1'b1;
      columns[column]             = key_crc(seed, probe) ^ origin;
    end
    key[HASH_FREE_LSB+:32] = inv_gf2_pkg::solve_gf2(columns, target ^ origin);
    return key;
  endfunction

  // ===========================================================================
  // Profile mask
  // ===========================================================================
  // Field spans by field number, from the key layout table of the
  // specification, kept apart from the shared package on purpose.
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

  function automatic logic [KEY_W-1:0] model_mask(input inv_profile_t prof);
    logic        [KEY_W-1:0] mask;
    int unsigned             prefix;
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

  // ===========================================================================
  // Committed table state
  // ===========================================================================
  class lookup_model;
    int unsigned num_banks;
    int unsigned tcam_entries;
    int unsigned rule_ids;
    int unsigned row_bits;
    inv_profile_t profile[MAX_BANKS];
    exact_rule_t exact[$];
    tcam_rule_t tcam[int unsigned];

    function new(input int unsigned num_banks, input int unsigned bank_entries,
                 input int unsigned tcam_entries);
      this.num_banks    = num_banks;
      this.tcam_entries = tcam_entries;
      this.rule_ids     = num_banks * bank_entries + tcam_entries;
      this.row_bits     = (bank_entries >= 16) ? $clog2(bank_entries / 8) : 1;
      foreach (profile[bank]) profile[bank] = '0;
    endfunction

    function lookup_model clone();
      lookup_model other;
      other          = new(num_banks, 0, tcam_entries);
      other.rule_ids = rule_ids;
      other.row_bits = row_bits;
      other.profile  = profile;
      other.exact    = exact;
      other.tcam     = tcam;
      return other;
    endfunction

    function inv_key_t bank_key(input int unsigned bank, input inv_key_t key);
      return key & model_mask(profile[bank]);
    endfunction

    // index of the rule stored under the masked key, -1 when absent
    function int find_exact(input int unsigned bank, input inv_key_t key);
      inv_key_t masked;
      masked = bank_key(bank, key);
      foreach (exact[idx]) begin
        if (exact[idx].bank == bank && exact[idx].key == masked) return idx;
      end
      return -1;
    endfunction

    function int unsigned bank_count(input int unsigned bank);
      int unsigned count;
      count = 0;
      foreach (exact[idx]) begin
        if (exact[idx].bank == bank) count++;
      end
      return count;
    endfunction

    // -------------------------------------------------------------------------
    // Room for an insert
    // -------------------------------------------------------------------------
    // Only keys that hash to a bucket can sit in it, and the stash takes any
    // key, so a count of the bank's keys by bucket tells when an insert must
    // succeed and when it must find no room. In between either outcome is
    // allowed.
    function int unsigned row_a(input int unsigned bank, input inv_key_t masked);
      return key_crc(profile[bank].seed, masked) & ((32'd1 << row_bits) - 1);
    endfunction

    function int unsigned row_b(input int unsigned bank, input inv_key_t masked);
      return (key_crc(profile[bank].seed, masked) >> 16) & ((32'd1 << row_bits) - 1);
    endfunction

    // places among the two buckets and the stash that may be taken
    function int unsigned places_taken_bound(input int unsigned bank, input inv_key_t key);
      inv_key_t    masked;
      int unsigned bucket_a;
      int unsigned bucket_b;
      int unsigned in_a;
      int unsigned in_b;
      int unsigned in_bank;
      int unsigned bound;
      masked   = bank_key(bank, key);
      bucket_a = row_a(bank, masked);
      bucket_b = row_b(bank, masked);
      in_a     = 0;
      in_b     = 0;
      in_bank  = 0;
      foreach (exact[idx]) begin
        if (exact[idx].bank == bank) begin
          in_bank++;
          if (exact[idx].row_a == bucket_a) in_a++;
          if (exact[idx].row_b == bucket_b) in_b++;
        end
      end
      bound = ((in_a < BUCKET_WAYS) ? in_a : BUCKET_WAYS)
            + ((in_b < BUCKET_WAYS) ? in_b : BUCKET_WAYS)
            + ((in_bank < STASH_SIZE) ? in_bank : STASH_SIZE);
      return (in_bank < bound) ? in_bank : bound;
    endfunction

    // PLACES keys that hash to both buckets fill them and the stash, and no
    // move can free a way for a key of the same two buckets
    function bit surely_full(input int unsigned bank, input inv_key_t key);
      inv_key_t    masked;
      int unsigned bucket_a;
      int unsigned bucket_b;
      int unsigned same;
      masked   = bank_key(bank, key);
      bucket_a = row_a(bank, masked);
      bucket_b = row_b(bank, masked);
      same     = 0;
      foreach (exact[idx]) begin
        if (exact[idx].bank == bank && exact[idx].row_a == bucket_a
            && exact[idx].row_b == bucket_b) begin
          same++;
        end
      end
      return same >= PLACES;
    endfunction

    function bit full_allowed(input inv_cmd_t cmd);
      if (cmd.opcode != CMD_EXACT_INSERT || cmd.bank >= num_banks || cmd.rule_id >= rule_ids) begin
        return 1'b0;
      end
      if (find_exact(cmd.bank, cmd.key) >= 0) return 1'b0;
      return places_taken_bound(cmd.bank, cmd.key) >= PLACES;
    endfunction

    function bit tcam_valid(input int unsigned slot);
      return tcam.exists(slot);
    endfunction

    function bit rule_in_use(input int unsigned rule_id);
      foreach (exact[idx]) begin
        if (exact[idx].rule_id == RULE_ID_W'(rule_id)) return 1'b1;
      end
      foreach (tcam[slot]) begin
        if (tcam[slot].rule_id == RULE_ID_W'(rule_id)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Lookup: highest priority, ties to the lower bank, exact before ternary,
    // then the lower ternary slot
    // -------------------------------------------------------------------------
    function model_result_t lookup(input inv_key_t key);
      model_result_t best;
      int            idx;
      best = '0;
      for (int unsigned bank = 0; bank < num_banks; bank++) begin
        idx = find_exact(bank, key);
        if (idx >= 0 && (!best.hit || exact[idx].prio > best.prio)) begin
          best.hit     = 1'b1;
          best.rule_id = exact[idx].rule_id;
          best.prio    = exact[idx].prio;
          best.action  = exact[idx].action;
        end
      end
      foreach (tcam[slot]) begin
        if ((((key ^ tcam[slot].value) & tcam[slot].mask) == '0)
            && (!best.hit || tcam[slot].prio > best.prio)) begin
          best.hit     = 1'b1;
          best.rule_id = tcam[slot].rule_id;
          best.prio    = tcam[slot].prio;
          best.action  = tcam[slot].action;
        end
      end
      return best;
    endfunction

    // -------------------------------------------------------------------------
    // Command: returns the status and commits an OK command
    // -------------------------------------------------------------------------
    function inv_status_e apply(input inv_cmd_t cmd);
      int idx;
      case (cmd.opcode)
        CMD_PROFILE_SET: begin
          if (cmd.bank >= num_banks || cmd.profile.src_prefix > LONGEST_PREFIX
              || cmd.profile.dst_prefix > LONGEST_PREFIX)
            return ST_BAD_ARG;
          if (bank_count(cmd.bank) != 0) return ST_BUSY;
          profile[cmd.bank] = cmd.profile;
          return ST_OK;
        end
        CMD_EXACT_INSERT: begin
          if (cmd.bank >= num_banks || cmd.rule_id >= rule_ids) return ST_BAD_ARG;
          if (find_exact(cmd.bank, cmd.key) >= 0) return ST_EXISTS;
          if (surely_full(cmd.bank, cmd.key)) return ST_FULL;
          exact.push_back('{bank: cmd.bank, key: bank_key(cmd.bank, cmd.key),
                          rule_id: cmd.rule_id, prio: cmd.prio, action: cmd.action,
                          timeout: cmd.timeout,
                          row_a: row_a(cmd.bank, bank_key(cmd.bank, cmd.key)),
                          row_b: row_b(cmd.bank, bank_key(cmd.bank, cmd.key))});
          return ST_OK;
        end
        CMD_EXACT_DELETE: begin
          if (cmd.bank >= num_banks) return ST_BAD_ARG;
          idx = find_exact(cmd.bank, cmd.key);
          if (idx < 0) return ST_NOT_FOUND;
          exact.delete(idx);
          return ST_OK;
        end
        CMD_EXACT_MODIFY: begin
          if (cmd.bank >= num_banks) return ST_BAD_ARG;
          idx = find_exact(cmd.bank, cmd.key);
          if (idx < 0) return ST_NOT_FOUND;
          exact[idx].prio    = cmd.prio;
          exact[idx].action  = cmd.action;
          exact[idx].timeout = cmd.timeout;
          return ST_OK;
        end
        CMD_TCAM_WRITE: begin
          if (cmd.slot >= tcam_entries || cmd.rule_id >= rule_ids
              || (cmd.retire_en && cmd.retire_slot >= tcam_entries))
            return ST_BAD_ARG;
          if (tcam_valid(cmd.slot)) return ST_BUSY;
          tcam[cmd.slot] = '{
              value: cmd.key,
              mask: cmd.mask,
              rule_id: cmd.rule_id,
              prio: cmd.prio,
              action: cmd.action,
              timeout: cmd.timeout
          };
          if (cmd.retire_en) tcam.delete(cmd.retire_slot);
          return ST_OK;
        end
        CMD_TCAM_MODIFY: begin
          if (cmd.slot >= tcam_entries) return ST_BAD_ARG;
          if (!tcam_valid(cmd.slot)) return ST_NOT_FOUND;
          tcam[cmd.slot].prio    = cmd.prio;
          tcam[cmd.slot].action  = cmd.action;
          tcam[cmd.slot].timeout = cmd.timeout;
          return ST_OK;
        end
        CMD_TCAM_DELETE: begin
          if (cmd.slot >= tcam_entries) return ST_BAD_ARG;
          if (!tcam_valid(cmd.slot)) return ST_NOT_FOUND;
          tcam.delete(cmd.slot);
          return ST_OK;
        end
        default: return ST_BAD_ARG;
      endcase
    endfunction

  endclass

endpackage
