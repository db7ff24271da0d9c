// =============================================================================
// inv_ctrl_regs.sv : register file, staging registers and read mux
// =============================================================================

`include "inv_assert.svh"

module inv_ctrl_regs
  import inv_pkg::*;
  import inv_reg_pkg::*;
#(
    parameter  int unsigned NUM_BANKS       = 4,
    parameter  int unsigned BANK_ENTRIES    = 8192,
    parameter  int unsigned TCAM_ENTRIES    = 512,
    parameter  int unsigned TCAM_SLICE_BITS = 8,
    parameter  bit          LOOKUP_VARIANT  = 1'b0,
    parameter  int unsigned QUEUE_DEPTH     = 16,
    localparam int unsigned LEVEL_W         = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned NUM_BLOCKS      = LOOKUP_VARIANT ? 1 : NUM_PORTS,
    localparam int unsigned BLOCK_W         = clog2_min1(NUM_BLOCKS)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // register access
    input  logic                   wr_valid_i,
    input  logic     [ ADDR_W-1:0] wr_addr_i,
    input  logic     [       31:0] wr_data_i,
    output logic                   wr_error_o,
    input  logic     [ ADDR_W-1:0] rd_addr_i,
    output logic     [       31:0] rd_data_o,
    output logic                   rd_error_o,
    // configuration and status
    output inv_cfg_t               cfg_o,
    input  logic                   tables_ready_i,
    output logic                   irq_o,
    input  logic                   graph_irq_i,
    // command staging and doorbell
    output inv_cmd_t               cmd_o,
    output logic                   doorbell_o,
    input  logic                   cmd_full_i,
    input  logic                   cmd_busy_i,
    // queues
    output logic                   cpl_pop_o,
    input  logic                   cpl_valid_i,
    input  inv_cpl_t               cpl_head_i,
    input  logic     [LEVEL_W-1:0] cpl_level_i,
    output logic                   evt_pop_o,
    input  logic                   evt_valid_i,
    input  inv_evt_t               evt_head_i,
    input  logic     [LEVEL_W-1:0] evt_level_i,
    input  logic                   evt_refused_i,
    // counters
    output logic     [BLOCK_W-1:0] cnt_block_o,
    output logic     [        3:0] cnt_index_o,
    input  logic     [       31:0] cnt_data_i
);

  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned KEY_INDEX_W = $clog2(KEY_WORDS);
  localparam int unsigned ACT_INDEX_W = $clog2(ACT_WORDS);

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t word(input logic [ADDR_W-1:0] offset);
    return word_t'(offset >> 2);
  endfunction

  // word offsets of the registers
  localparam word_t W_AGE_TICK = word(REG_AGE_TICK);
  localparam word_t W_CMD_ACT0 = word(REG_CMD_ACT0);
  localparam word_t W_CMD_CTRL = word(REG_CMD_CTRL);
  localparam word_t W_CMD_KEY0 = word(REG_CMD_KEY0);
  localparam word_t W_CMD_MASK0 = word(REG_CMD_MASK0);
  localparam word_t W_CMD_PRIO = word(REG_CMD_PRIO);
  localparam word_t W_CMD_PROF = word(REG_CMD_PROF);
  localparam word_t W_CMD_RULE = word(REG_CMD_RULE);
  localparam word_t W_CMD_SEED = word(REG_CMD_SEED);
  localparam word_t W_CMD_SLOT = word(REG_CMD_SLOT);
  localparam word_t W_CNT_BASE = word(REG_CNT_BASE);
  localparam word_t W_CONFIG = word(REG_CONFIG);
  localparam word_t W_CPL_DATA0_H = word(REG_CPL_DATA0_H);
  localparam word_t W_CPL_DATA0_L = word(REG_CPL_DATA0_L);
  localparam word_t W_CPL_DATA1_H = word(REG_CPL_DATA1_H);
  localparam word_t W_CPL_DATA1_L = word(REG_CPL_DATA1_L);
  localparam word_t W_CPL_HEAD = word(REG_CPL_HEAD);
  localparam word_t W_CPL_POP = word(REG_CPL_POP);
  localparam word_t W_DB_REFUSED = word(REG_DB_REFUSED);
  localparam word_t W_DOORBELL = word(REG_DOORBELL);
  localparam word_t W_ERROR = word(REG_ERROR);
  localparam word_t W_EVT_DROPS = word(REG_EVT_DROPS);
  localparam word_t W_EVT_HEAD = word(REG_EVT_HEAD);
  localparam word_t W_EVT_INFO = word(REG_EVT_INFO);
  localparam word_t W_EVT_POP = word(REG_EVT_POP);
  localparam word_t W_EVT_RULE = word(REG_EVT_RULE);
  localparam word_t W_ID = word(REG_ID);
  localparam word_t W_IRQ_ENABLE = word(REG_IRQ_ENABLE);
  localparam word_t W_IRQ_STATUS = word(REG_IRQ_STATUS);
  localparam word_t W_MISS_CFG = word(REG_MISS_CFG);
  localparam word_t W_RESERVE = word(REG_RESERVE);
  localparam word_t W_STATUS = word(REG_STATUS);
  localparam word_t W_TOKEN_CFG0 = word(REG_TOKEN_CFG0);
  localparam word_t W_TOKEN_CFG1 = word(REG_TOKEN_CFG1);

  // the graph cause exists in the nic only
  localparam int unsigned IRQ_CAUSES = IRQ_GRAPH + 1;
  localparam logic [IRQ_CAUSES-1:0] IRQ_MASK = LOOKUP_VARIANT ? 4'b0111 : 4'b1111;

  // reset values
  localparam logic [31:0] MISS_CFG_RESET = 32'h0100_0100;
  localparam logic [15:0] TOKEN_PERIOD_RESET = 16'd16;
  localparam logic [3:0] TOKEN_BURST_RESET = 4'd8;
  localparam logic [3:0] RESERVE_RESET = 4'd3;

  // counter blocks: 16 words each from CNT_BASE
  localparam int unsigned CNT_WORDS = 16;
  localparam int unsigned CNT_INDEX_W = 4;
  localparam word_t CNT_FIRST = W_CNT_BASE;
  localparam int unsigned CNT_BLOCK_WDS = 32'(REG_CNT_STRIDE) / 4;
  localparam int unsigned CNT_BLOCK_HI = 32'(CNT_FIRST) >> CNT_INDEX_W;

  // CONFIG fields
  localparam logic [31:0] CONFIG_VALUE = {
    15'd0,
    LOOKUP_VARIANT,
    4'(TCAM_SLICE_BITS),
    4'($clog2(TCAM_ENTRIES)),
    4'($clog2(BANK_ENTRIES)),
    4'(NUM_BANKS)
  };

  // ===========================================================================
  // Decode
  // ===========================================================================

  word_t                   wr_word;
  word_t                   rd_word;
  logic  [KEY_INDEX_W-1:0] wr_key_index;
  logic  [ACT_INDEX_W-1:0] wr_act_index;
  logic  [KEY_INDEX_W-1:0] rd_key_index;
  logic  [ACT_INDEX_W-1:0] rd_act_index;

  assign wr_word = word(wr_addr_i);
  assign rd_word = word(rd_addr_i);

  // word n of a staging family, as each family starts on a multiple of its size
  localparam bit STAGING_ALIGNED = ((32'(W_CMD_KEY0) % KEY_WORDS) == 0)
      && ((32'(W_CMD_MASK0) % KEY_WORDS) == 0) && ((32'(W_CMD_ACT0) % ACT_WORDS) == 0);

  assign wr_key_index = wr_word[KEY_INDEX_W-1:0];
  assign wr_act_index = wr_word[ACT_INDEX_W-1:0];
  assign rd_key_index = rd_word[KEY_INDEX_W-1:0];
  assign rd_act_index = rd_word[ACT_INDEX_W-1:0];

  function automatic logic in_range(input word_t value, input word_t first,
                                    input int unsigned count);
    return (value >= first) && (32'(value) < 32'(first) + count);
  endfunction

  function automatic logic is_counter(input word_t value);
    int unsigned block;
    block = 32'(value[WORD_W-1:CNT_INDEX_W]);
    return (block >= CNT_BLOCK_HI) && (block < CNT_BLOCK_HI + NUM_BLOCKS)
        && (32'(value[CNT_INDEX_W-1:0]) < CNT_WORDS);
  endfunction

  function automatic logic is_read_only(input word_t value);
    case (value)
      W_ID, W_CONFIG, W_STATUS, W_IRQ_STATUS, W_DB_REFUSED, W_EVT_DROPS: return 1'b1;
      W_CPL_HEAD, W_CPL_DATA0_L, W_CPL_DATA0_H, W_CPL_DATA1_L, W_CPL_DATA1_H: return 1'b1;
      W_EVT_HEAD, W_EVT_RULE, W_EVT_INFO: return 1'b1;
      default: return is_counter(value);
    endcase
  endfunction

  function automatic logic is_write_only(input word_t value);
    case (value)
      W_DOORBELL, W_CPL_POP, W_EVT_POP: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_read_write(input word_t value);
    case (value)
      W_IRQ_ENABLE, W_ERROR, W_AGE_TICK, W_RESERVE, W_MISS_CFG: return 1'b1;
      W_TOKEN_CFG0, W_TOKEN_CFG1: return 1'b1;
      W_CMD_CTRL, W_CMD_RULE, W_CMD_PRIO, W_CMD_SLOT, W_CMD_PROF, W_CMD_SEED: return 1'b1;
      default: begin
        return in_range(value, W_CMD_KEY0, KEY_WORDS) || in_range(value, W_CMD_MASK0, KEY_WORDS) ||
            in_range(value, W_CMD_ACT0, ACT_WORDS);
      end
    endcase
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [IRQ_CAUSES-1:0]       irq_enable_q;
  logic [           1:0]       error_q;
  logic [          31:0]       db_refused_q;
  logic [          31:0]       evt_drops_q;
  logic [          31:0]       age_tick_q;
  logic [           3:0]       reserve_q;
  logic [          31:0]       miss_cfg_q;
  logic [           1:0][15:0] token_period_q;
  logic [           1:0][ 3:0] token_burst_q;
  logic [ NUM_PORTS-1:0]       token_write_q;
  logic [          31:0]       cmd_ctrl_q;
  logic [ RULE_ID_W-1:0]       cmd_rule_q;
  logic [          31:0]       cmd_prio_q;
  logic [          31:0]       cmd_slot_q;
  logic [          31:0]       cmd_prof_q;
  logic [          31:0]       cmd_seed_q;
  logic [ KEY_WORDS-1:0][31:0] cmd_key_q;
  logic [ KEY_WORDS-1:0][31:0] cmd_mask_q;
  logic [ ACT_WORDS-1:0][31:0] cmd_act_q;
  logic                        irq_q;

  logic                        wr_mapped;
  logic                        doorbell_write;
  logic                        doorbell_refused;
  logic [           1:0]       error_set;
  logic [           1:0]       error_clear;
  logic [IRQ_CAUSES-1:0]       irq_cause;

  assign irq_cause[IRQ_CPL]   = cpl_valid_i;
  assign irq_cause[IRQ_EVT]   = evt_valid_i;
  assign irq_cause[IRQ_ERROR] = |error_q;
  assign irq_cause[IRQ_GRAPH] = graph_irq_i && !LOOKUP_VARIANT;

  // reserved bits are never stored
  localparam logic [31:0] CTRL_MASK = 32'hFFFF_00FF;
  localparam logic [31:0] SLOT_MASK = 32'h87FF_07FF;
  localparam logic [31:0] PROF_MASK = 32'hFFFF_7FFF;
  localparam logic [31:0] MISS_MASK = 32'h01FF_01FF;
  localparam logic [31:0] ACT7_MASK = 32'h0000_03FF;

  assign wr_mapped = is_read_only(wr_word) || is_write_only(wr_word) || is_read_write(wr_word);
  assign doorbell_write = wr_valid_i && (wr_word == W_DOORBELL);
  assign doorbell_refused = doorbell_write && cmd_full_i;
  assign doorbell_o = doorbell_write && !cmd_full_i;
  assign wr_error_o = !wr_mapped || doorbell_refused;

  assign cpl_pop_o = wr_valid_i && (wr_word == W_CPL_POP);
  assign evt_pop_o = wr_valid_i && (wr_word == W_EVT_POP);

  // a new error in the cycle of its clear leaves the bit set
  assign error_set[ERR_DOORBELL_FULL] = doorbell_refused;
  assign error_set[ERR_EVT_OVERFLOW] = evt_refused_i;
  assign error_clear = (wr_valid_i && (wr_word == W_ERROR)) ? wr_data_i[1:0] : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q   <= '0;
      error_q        <= '0;
      db_refused_q   <= '0;
      evt_drops_q    <= '0;
      age_tick_q     <= '0;
      reserve_q      <= RESERVE_RESET;
      miss_cfg_q     <= MISS_CFG_RESET;
      token_period_q <= {TOKEN_PERIOD_RESET, TOKEN_PERIOD_RESET};
      token_burst_q  <= {TOKEN_BURST_RESET, TOKEN_BURST_RESET};
      token_write_q  <= '0;
      cmd_ctrl_q     <= '0;
      cmd_rule_q     <= '0;
      cmd_prio_q     <= '0;
      cmd_slot_q     <= '0;
      cmd_prof_q     <= '0;
      cmd_seed_q     <= '0;
      cmd_key_q      <= '0;
      cmd_mask_q     <= '0;
      cmd_act_q      <= '0;
      irq_q          <= 1'b0;
    end else begin
      error_q <= (error_q & ~error_clear) | error_set;
      if (doorbell_refused) begin
        db_refused_q <= db_refused_q + 32'd1;
      end
      if (evt_refused_i) begin
        evt_drops_q <= evt_drops_q + 32'd1;
      end

      // one pulse per write, with the new value, so a repeated value refills
      token_write_q[0] <= wr_valid_i && (wr_word == W_TOKEN_CFG0);
      token_write_q[1] <= wr_valid_i && (wr_word == W_TOKEN_CFG1);

      if (wr_valid_i) begin
        case (wr_word)
          W_IRQ_ENABLE: irq_enable_q <= wr_data_i[IRQ_CAUSES-1:0] & IRQ_MASK;
          W_AGE_TICK:   age_tick_q <= wr_data_i;
          W_RESERVE:    reserve_q <= wr_data_i[3:0];
          W_MISS_CFG:   miss_cfg_q <= wr_data_i & MISS_MASK;
          W_TOKEN_CFG0: begin
            token_period_q[0] <= wr_data_i[15:0];
            token_burst_q[0]  <= wr_data_i[19:16];
          end
          W_TOKEN_CFG1: begin
            token_period_q[1] <= wr_data_i[15:0];
            token_burst_q[1]  <= wr_data_i[19:16];
          end
          W_CMD_CTRL:   cmd_ctrl_q <= wr_data_i & CTRL_MASK;
          W_CMD_RULE:   cmd_rule_q <= wr_data_i[RULE_ID_W-1:0];
          W_CMD_PRIO:   cmd_prio_q <= wr_data_i;
          W_CMD_SLOT:   cmd_slot_q <= wr_data_i & SLOT_MASK;
          W_CMD_PROF:   cmd_prof_q <= wr_data_i & PROF_MASK;
          W_CMD_SEED:   cmd_seed_q <= wr_data_i;
          default: begin
            if (in_range(wr_word, W_CMD_KEY0, KEY_WORDS)) begin
              cmd_key_q[wr_key_index] <= wr_data_i;
            end
            if (in_range(wr_word, W_CMD_MASK0, KEY_WORDS)) begin
              cmd_mask_q[wr_key_index] <= wr_data_i;
            end
            if (in_range(wr_word, W_CMD_ACT0, ACT_WORDS)) begin
              cmd_act_q[wr_act_index] <= (32'(wr_act_index) == ACT_WORDS - 1) ?
                  (wr_data_i & ACT7_MASK) : wr_data_i;
            end
          end
        endcase
      end

      irq_q <= |(irq_cause & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Staged command and configuration
  // ===========================================================================

  logic [ACTION_W-1:0] act_bits;

  assign act_bits = ACTION_W'(cmd_act_q);

  always_comb begin
    cmd_o                    = '0;
    cmd_o.opcode             = inv_opcode_e'(cmd_ctrl_q[3:0]);
    cmd_o.bank               = cmd_ctrl_q[6:4];
    cmd_o.clear              = cmd_ctrl_q[7];
    cmd_o.tag                = cmd_ctrl_q[31:16];
    cmd_o.rule_id            = cmd_rule_q;
    cmd_o.prio               = cmd_prio_q[15:0];
    cmd_o.timeout            = cmd_prio_q[31:16];
    cmd_o.slot               = cmd_slot_q[10:0];
    cmd_o.retire_slot        = cmd_slot_q[26:16];
    cmd_o.retire_en          = cmd_slot_q[31];
    cmd_o.profile.field_en   = cmd_prof_q[14:0];
    cmd_o.profile.src_prefix = cmd_prof_q[23:16];
    cmd_o.profile.dst_prefix = cmd_prof_q[31:24];
    cmd_o.profile.seed       = cmd_seed_q;
    cmd_o.key                = inv_key_t'(cmd_key_q);
    cmd_o.mask               = KEY_W'(cmd_mask_q);
    cmd_o.action             = inv_action_t'(act_bits);
  end

  always_comb begin
    cfg_o                  = '0;
    cfg_o.miss_queue[0]    = miss_cfg_q[7:0];
    cfg_o.miss_to_queue[0] = miss_cfg_q[8];
    cfg_o.miss_queue[1]    = miss_cfg_q[23:16];
    cfg_o.miss_to_queue[1] = miss_cfg_q[24];
    cfg_o.token_period     = token_period_q;
    cfg_o.token_burst      = token_burst_q;
    cfg_o.token_write      = token_write_q;
    cfg_o.age_tick         = age_tick_q;
    cfg_o.reserve          = reserve_q;
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic [31:0] status_value;
  logic [31:0] cpl_head_value;
  logic [31:0] evt_head_value;

  always_comb begin
    status_value                            = '0;
    status_value[STATUS_READY]              = tables_ready_i;
    status_value[STATUS_CMD_FULL]           = cmd_full_i;
    status_value[STATUS_CMD_BUSY]           = cmd_busy_i;
    status_value[STATUS_CPL_LEVEL+:LEVEL_W] = cpl_level_i;
    status_value[STATUS_EVT_LEVEL+:LEVEL_W] = evt_level_i;

    cpl_head_value                          = '0;
    cpl_head_value[0]                       = cpl_valid_i;
    cpl_head_value[7:4]                     = cpl_head_i.opcode;
    cpl_head_value[11:8]                    = cpl_head_i.status;
    cpl_head_value[31:16]                   = cpl_head_i.tag;

    evt_head_value                          = '0;
    evt_head_value[0]                       = evt_valid_i;
    evt_head_value[7:4]                     = evt_head_i.kind;
  end

  assign cnt_block_o = BLOCK_W'(32'(rd_word[WORD_W-1:CNT_INDEX_W]) - CNT_BLOCK_HI);
  assign cnt_index_o = rd_word[CNT_INDEX_W-1:0];

  always_comb begin
    rd_data_o  = '0;
    rd_error_o = 1'b0;
    case (rd_word)
      W_ID:          rd_data_o = ID_VALUE;
      W_CONFIG:      rd_data_o = CONFIG_VALUE;
      W_STATUS:      rd_data_o = status_value;
      W_IRQ_STATUS:  rd_data_o = 32'(irq_cause);
      W_IRQ_ENABLE:  rd_data_o = 32'(irq_enable_q);
      W_ERROR:       rd_data_o = 32'(error_q);
      W_DB_REFUSED:  rd_data_o = db_refused_q;
      W_AGE_TICK:    rd_data_o = age_tick_q;
      W_RESERVE:     rd_data_o = 32'(reserve_q);
      W_MISS_CFG:    rd_data_o = miss_cfg_q;
      W_TOKEN_CFG0:  rd_data_o = {12'd0, token_burst_q[0], token_period_q[0]};
      W_TOKEN_CFG1:  rd_data_o = {12'd0, token_burst_q[1], token_period_q[1]};
      W_EVT_DROPS:   rd_data_o = evt_drops_q;
      W_CMD_CTRL:    rd_data_o = cmd_ctrl_q;
      W_CMD_RULE:    rd_data_o = 32'(cmd_rule_q);
      W_CMD_PRIO:    rd_data_o = cmd_prio_q;
      W_CMD_SLOT:    rd_data_o = cmd_slot_q;
      W_CMD_PROF:    rd_data_o = cmd_prof_q;
      W_CMD_SEED:    rd_data_o = cmd_seed_q;
      W_DOORBELL:    rd_data_o = '0;
      W_CPL_HEAD:    rd_data_o = cpl_head_value;
      W_CPL_DATA0_L: rd_data_o = cpl_head_i.data0[31:0];
      W_CPL_DATA0_H: rd_data_o = cpl_head_i.data0[63:32];
      W_CPL_DATA1_L: rd_data_o = cpl_head_i.data1[31:0];
      W_CPL_DATA1_H: rd_data_o = cpl_head_i.data1[63:32];
      W_CPL_POP:     rd_data_o = '0;
      W_EVT_HEAD:    rd_data_o = evt_head_value;
      W_EVT_RULE:    rd_data_o = 32'(evt_head_i.rule_id);
      W_EVT_INFO:    rd_data_o = evt_head_i.info;
      W_EVT_POP:     rd_data_o = '0;
      default: begin
        if (in_range(rd_word, W_CMD_KEY0, KEY_WORDS)) begin
          rd_data_o = cmd_key_q[rd_key_index];
        end else if (in_range(rd_word, W_CMD_MASK0, KEY_WORDS)) begin
          rd_data_o = cmd_mask_q[rd_key_index];
        end else if (in_range(rd_word, W_CMD_ACT0, ACT_WORDS)) begin
          rd_data_o = cmd_act_q[rd_act_index];
        end else if (is_counter(rd_word)) begin
          rd_data_o = cnt_data_i;
        end else begin
          rd_error_o = 1'b1;
        end
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT_INIT(regs_key_words, (KEY_WORDS == 16) && (ACT_WORDS == 8))
  `INV_ASSERT_INIT(regs_action_fits, ACTION_W <= ACT_WORDS * 32)
  `INV_ASSERT_INIT(regs_staging_aligned, STAGING_ALIGNED)
  `INV_ASSERT_INIT(regs_cnt_layout,
                   (CNT_BLOCK_WDS == (1 << CNT_INDEX_W)) && ((32'(CNT_FIRST) % CNT_BLOCK_WDS) == 0))
  `INV_ASSERT_NEVER(regs_doorbell_full, doorbell_o && cmd_full_i)
  `INV_ASSERT(regs_token_write_one_port, $onehot0(token_write_q))

endmodule
