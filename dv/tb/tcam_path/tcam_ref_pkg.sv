// =============================================================================
// tcam_ref_pkg.sv : ternary rule table reference model
// =============================================================================

package tcam_ref_pkg;

  import inv_pkg::*;

  typedef logic [KEY_W-1:0] bits_t;

  // ===========================================================================
  // Random rules and keys
  // ===========================================================================
  class tcam_random;

    static function bits_t bits();
      bits_t value;
      for (int word = 0; word < KEY_W / 32; word++) begin
        value[word*32+:32] = $urandom;
      end
      return value;
    endfunction

    // catch-all, a few care bits, prefixes per 16-bit field, dense or exact
    static function bits_t mask();
      bits_t value;
      int unsigned kind;
      kind  = $urandom_range(19);
      value = '0;
      if (kind == 0) begin
        value = '0;
      end else if (kind <= 6) begin
        repeat ($urandom_range(12, 1)) value[$urandom_range(KEY_W-1)] = 1'b1;
      end else if (kind <= 12) begin
        for (int chunk = 0; chunk < KEY_W / 16; chunk++) begin
          if ($urandom_range(1) != 0) value[chunk*16+:16] = 16'hFFFF << $urandom_range(15);
        end
      end else if (kind <= 17) begin
        for (int bit_idx = 0; bit_idx < KEY_W; bit_idx++) begin
          value[bit_idx] = ($urandom_range(7) != 0);
        end
      end else begin
        value = '1;
      end
      return value;
    endfunction

    // small values give frequent ties
    static function logic [PRIO_W-1:0] prio();
      return ($urandom_range(2) == 0) ? PRIO_W'($urandom) : PRIO_W'($urandom_range(7));
    endfunction

    static function bits_t key_for(input bits_t value, input bits_t mask);
      return (value & mask) | (bits() & ~mask);
    endfunction

  endclass

  // ===========================================================================
  // Rule table
  // ===========================================================================
  class tcam_model;

    int unsigned                 entries;
    int unsigned                 rule_ids;
    bit                          valid     [];
    bits_t                       value     [];
    bits_t                       mask      [];
    logic        [   PRIO_W-1:0] prio      [];
    logic        [RULE_ID_W-1:0] rule      [];
    int unsigned                 valid_list[$ ];

    function new(input int unsigned entries, input int unsigned rule_ids);
      this.entries = entries;
      this.rule_ids = rule_ids;
      valid = new[entries];
      value = new[entries];
      mask = new[entries];
      prio = new[entries];
      rule = new[entries];
      clear();
    endfunction

    // every slot is invalid after reset
    function void clear();
      foreach (valid[slot]) valid[slot] = 1'b0;
      valid_list.delete();
    endfunction

    function bit hits_slot(input int unsigned slot, input bits_t key);
      return valid[slot] && (((key ^ value[slot]) & mask[slot]) == '0);
    endfunction

    // highest priority among the matching valid slots, the lower slot on ties
    function inv_tcam_hit_t lookup(input bits_t key);
      inv_tcam_hit_t result;
      result = '0;
      foreach (valid_list[index]) begin
        int unsigned slot;
        slot = valid_list[index];
        if (hits_slot(
                slot, key
            ) && (!result.hit || (prio[slot] > result.prio) ||
                  ((prio[slot] == result.prio) && (slot < 32'(result.slot))))) begin
          result.hit     = 1'b1;
          result.slot    = TSLOT_W'(slot);
          result.rule_id = rule[slot];
          result.prio    = prio[slot];
        end
      end
      return result;
    endfunction

    function int unsigned match_count(input bits_t key);
      int unsigned count;
      count = 0;
      foreach (valid_list[index]) begin
        if (hits_slot(valid_list[index], key)) count++;
      end
      return count;
    endfunction

    function void set_valid(input int unsigned slot, input bit state);
      if (state && !valid[slot]) begin
        valid_list.push_back(slot);
      end else if (!state && valid[slot]) begin
        foreach (valid_list[index]) begin
          if (valid_list[index] == slot) begin
            valid_list.delete(index);
            break;
          end
        end
      end
      valid[slot] = state;
    endfunction

    // a granted slot commits the whole command
    function void commit(input inv_cmd_t command);
      int unsigned slot;
      slot = 32'(command.slot);
      case (command.opcode)
        CMD_TCAM_WRITE: begin
          if (command.retire_en) set_valid(32'(command.retire_slot), 1'b0);
          set_valid(slot, 1'b1);
          value[slot] = command.key;
          mask[slot]  = command.mask;
          prio[slot]  = command.prio;
          rule[slot]  = command.rule_id;
        end
        CMD_TCAM_MODIFY: prio[slot] = command.prio;
        CMD_TCAM_DELETE: set_valid(slot, 1'b0);
        default: begin
        end
      endcase
    endfunction

    // argument errors first, then the slot state
    function inv_status_e expected_status(input inv_cmd_t command);
      int unsigned slot;
      int unsigned retire;
      slot   = 32'(command.slot);
      retire = 32'(command.retire_slot);
      case (command.opcode)
        CMD_TCAM_WRITE: begin
          if (slot >= entries || 32'(command.rule_id) >= rule_ids) return ST_BAD_ARG;
          if (command.retire_en && (retire >= entries || retire == slot)) return ST_BAD_ARG;
          if (valid[slot]) return ST_BUSY;
          return ST_OK;
        end
        CMD_TCAM_MODIFY, CMD_TCAM_DELETE: begin
          if (slot >= entries) return ST_BAD_ARG;
          if (!valid[slot]) return ST_NOT_FOUND;
          return ST_OK;
        end
        default: return ST_BAD_ARG;
      endcase
    endfunction

    function int unsigned free_slot();
      int unsigned slot;
      for (int tries = 0; tries < 64; tries++) begin
        slot = $urandom_range(entries - 1);
        if (!valid[slot]) return slot;
      end
      for (slot = 0; slot < entries; slot++) begin
        if (!valid[slot]) return slot;
      end
      return 0;
    endfunction

    function int unsigned valid_slot();
      return valid_list[$urandom_range(valid_list.size()-1)];
    endfunction

    // table edges and tree halves get extra traffic
    function int unsigned hot_slot();
      case ($urandom_range(
          7
      ))
        0: return 0;
        1: return 1;
        2: return entries - 1;
        3: return entries - 2;
        4: return entries / 2;
        5: return entries / 2 - 1;
        default: return $urandom_range(entries - 1);
      endcase
    endfunction

    function bits_t hit_key(input int unsigned slot);
      return tcam_random::key_for(value[slot], mask[slot]);
    endfunction

  endclass

endpackage
