// =============================================================================
// inv_parse_graph.sv : parse graph copies, registers and commits
// =============================================================================

`include "inv_assert.svh"

module inv_parse_graph
  import inv_parse_pkg::*;
  import inv_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // register access
    input logic reg_wr_valid_i,
    input logic [inv_reg_pkg::ADDR_W-1:0] reg_wr_addr_i,
    input logic [31:0] reg_wr_data_i,
    output logic reg_wr_error_o,
    input logic [inv_reg_pkg::ADDR_W-1:0] reg_rd_addr_i,
    output logic [31:0] reg_rd_data_o,
    output logic reg_rd_error_o,
    output logic done_o,
    // parse stages
    input logic [inv_pkg::NUM_PORTS-1:0][inv_parse_pkg::GRAPH_COPIES-1:0] busy_i,
    output logic copy_o,
    output inv_parse_pkg::inv_parse_graph_t [inv_parse_pkg::GRAPH_COPIES-1:0] graph_o
);

  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned TPID_INDEX_W = $clog2(TPID_REGS);
  localparam int unsigned TRANS_INDEX_W = $clog2(PARSE_TRANSITIONS);
  localparam int unsigned STATE_SPAN = PARSE_STATES * STATE_STRIDE;
  localparam int unsigned TRANS_SPAN = PARSE_TRANSITIONS * TRANS_STRIDE;
  localparam int unsigned STATE_SHIFT = $clog2(STATE_STRIDE);
  localparam int unsigned TRANS_SHIFT = $clog2(TRANS_STRIDE);
  localparam int unsigned FIELD_W = TRANS_SHIFT - 2;

  // words of a transition entry
  localparam logic [FIELD_W-1:0] F_VALUE = FIELD_W'(TRANS_VALUE >> 2);
  localparam logic [FIELD_W-1:0] F_MASK = FIELD_W'(TRANS_MASK >> 2);
  localparam logic [FIELD_W-1:0] F_STATE = FIELD_W'(TRANS_STATE >> 2);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [PARSE_STATE_W-1:0] state_index_t;
  typedef logic [TRANS_INDEX_W-1:0] trans_index_t;
  typedef inv_parse_state_t [PARSE_STATES-1:0] state_table_t;

  // ===========================================================================
  // Reset graph
  // ===========================================================================

  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam state_index_t STATE_IPV4 = 5'd1;
  localparam state_index_t STATE_TCP = 5'd2;
  localparam state_index_t STATE_UDP = 5'd3;
  localparam state_index_t STATE_ICMP = 5'd4;
  localparam state_index_t STATE_MATCH_ALL = '1;

  // offsets and the base length in bytes, as the registers hold them
  function automatic inv_parse_state_t state_entry(
      input inv_header_kind_e kind, input logic [LOOK_AT_W:0] look_a,
      input logic [LOOK_AT_W:0] look_b, input logic [7:0] length_mask,
      input logic [LENGTH_BASE_W:0] length_base);
    inv_parse_state_t entry;
    entry             = '0;
    entry.kind        = kind;
    entry.look_a      = LOOK_AT_W'(look_a >> 1);
    entry.look_b      = LOOK_AT_W'(look_b >> 1);
    entry.length_mask = length_mask;
    entry.length_base = LENGTH_BASE_W'(length_base >> 1);
    return entry;
  endfunction

  function automatic state_table_t reset_states();
    state_table_t entries;
    entries             = '0;
    entries[0]          = state_entry(HDR_L2, 0, 0, 8'h00, 0);
    entries[STATE_IPV4] = state_entry(HDR_IPV4, 6, 8, 8'h0F, 0);
    entries[STATE_TCP]  = state_entry(HDR_PORTS, 0, 2, 8'h00, 20);
    entries[STATE_UDP]  = state_entry(HDR_PORTS, 2, 0, 8'h00, 8);
    entries[STATE_ICMP] = state_entry(HDR_ICMP, 0, 0, 8'h00, 4);
    return entries;
  endfunction

  localparam state_table_t RESET_STATES = reset_states();

  function automatic inv_parse_trans_t trans_entry(
      input state_index_t state, input logic [31:0] value, input logic [31:0] mask,
      input state_index_t next_state);
    inv_parse_trans_t entry;
    entry                   = '0;
    entry.valid             = 1'b1;
    entry.value.state       = state;
    entry.mask.state        = STATE_MATCH_ALL;
    entry.value.lookahead   = value;
    entry.mask.lookahead    = mask;
    entry.action.next_state = next_state;
    entry.action.next       = RESET_STATES[next_state];
    return entry;
  endfunction

  function automatic inv_parse_graph_t reset_graph();
    inv_parse_graph_t graph;
    graph             = '0;
    graph.tpid[0]     = TPID_CTAG;
    graph.tpid[1]     = TPID_STAG;
    graph.tpid_enable = 4'b0011;
    // the empty entries name state 0 and carry its entry like every other
    for (int unsigned index = 0; index < PARSE_TRANSITIONS; index++) begin
      graph.trans[index].action.next = RESET_STATES[0];
    end
    graph.trans[0] = trans_entry(5'd0, 32'h0800_0000, 32'hFFFF_0000, STATE_IPV4);
    graph.trans[1] = trans_entry(STATE_IPV4, 32'h0000_0006, 32'h1FFF_00FF, STATE_TCP);
    graph.trans[2] = trans_entry(STATE_IPV4, 32'h0000_0011, 32'h1FFF_00FF, STATE_UDP);
    graph.trans[3] = trans_entry(STATE_IPV4, 32'h0000_0001, 32'h1FFF_00FF, STATE_ICMP);
    return graph;
  endfunction

  localparam inv_parse_graph_t RESET_GRAPH = reset_graph();

  // ===========================================================================
  // Decode
  // ===========================================================================

  localparam word_t W_CTRL = word_t'(REG_GRAPH_CTRL >> 2);
  localparam word_t W_STATUS = word_t'(REG_GRAPH_STATUS >> 2);

  function automatic logic is_tpid(input logic [ADDR_W-1:0] addr);
    return (addr >= REG_TPID0) && (32'(addr) < 32'(REG_TPID0) + 4 * TPID_REGS);
  endfunction

  function automatic logic is_state(input logic [ADDR_W-1:0] addr);
    return (addr >= REG_STATE0_A) && (32'(addr) < 32'(REG_STATE0_A) + STATE_SPAN);
  endfunction

  function automatic logic is_trans(input logic [ADDR_W-1:0] addr);
    return (addr >= REG_TRANS0_VALUE) && (32'(addr) < 32'(REG_TRANS0_VALUE) + TRANS_SPAN);
  endfunction

  // every table starts on a multiple of its size, so the index is a bit field
  localparam bit TABLES_ALIGNED = ((32'(REG_TPID0) % (4 * TPID_REGS)) == 0)
      && ((32'(REG_STATE0_A) % STATE_SPAN) == 0) && ((32'(REG_TRANS0_VALUE) % TRANS_SPAN) == 0);

  logic                            wr_ctrl;
  logic                            wr_status;
  logic                            wr_tpid;
  logic                            wr_state;
  logic                            wr_trans;
  logic                            wr_shadow;
  logic         [TPID_INDEX_W-1:0] wr_tpid_index;
  state_index_t                    wr_state_index;
  logic                            wr_state_b;
  trans_index_t                    wr_trans_index;
  logic         [     FIELD_W-1:0] wr_trans_field;
  logic                            commit_request;
  logic                            commit;
  logic                            refused;
  logic                            pending_q;

  assign wr_ctrl        = word_t'(reg_wr_addr_i >> 2) == W_CTRL;
  assign wr_status      = word_t'(reg_wr_addr_i >> 2) == W_STATUS;
  assign wr_tpid        = is_tpid(reg_wr_addr_i);
  assign wr_state       = is_state(reg_wr_addr_i);
  assign wr_trans       = is_trans(reg_wr_addr_i);
  assign wr_tpid_index  = reg_wr_addr_i[2+:TPID_INDEX_W];
  assign wr_state_index = reg_wr_addr_i[STATE_SHIFT+:PARSE_STATE_W];
  assign wr_state_b     = reg_wr_addr_i[2];
  assign wr_trans_index = reg_wr_addr_i[TRANS_SHIFT+:TRANS_INDEX_W];
  assign wr_trans_field = reg_wr_addr_i[2+:FIELD_W];

  assign commit_request = wr_ctrl && reg_wr_data_i[GRAPH_COMMIT];
  assign wr_shadow      = wr_tpid || wr_state || wr_trans;

  // a write of the graph or a second commit during a pending commit
  assign refused        = pending_q && (wr_shadow || commit_request);
  assign reg_wr_error_o = !(wr_ctrl || wr_status || wr_shadow) || refused;
  assign commit         = reg_wr_valid_i && commit_request && !pending_q;

  // ===========================================================================
  // State table of the registers
  // ===========================================================================

  inv_parse_state_t [PARSE_STATES-1:1] state_q;
  state_table_t                        states;
  inv_parse_state_t                    state_written;
  logic                                state_write;

  always_comb begin
    states[0] = RESET_STATES[0];
    for (int unsigned index = 1; index < PARSE_STATES; index++) begin
      states[index] = state_q[index];
    end
  end

  // state 0 is fixed, a write to it is ignored
  assign state_write = reg_wr_valid_i && wr_state && !pending_q && (wr_state_index != '0);

  always_comb begin
    state_written = states[wr_state_index];
    if (wr_state_b) begin
      state_written.length_mask = reg_wr_data_i[STATE_LENGTH_MASK+:8];
      state_written.length_base = reg_wr_data_i[STATE_LENGTH_BASE+1+:LENGTH_BASE_W];
    end else begin
      state_written.kind        = inv_header_kind_e'(reg_wr_data_i[STATE_KIND+:3]);
      state_written.look_a      = reg_wr_data_i[STATE_LOOK_A+1+:LOOK_AT_W];
      state_written.look_b      = reg_wr_data_i[STATE_LOOK_B+1+:LOOK_AT_W];
      state_written.length_at   = reg_wr_data_i[STATE_LENGTH_AT+:LENGTH_AT_W];
      state_written.length_by_8 = reg_wr_data_i[STATE_LENGTH_BY_8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 1; index < PARSE_STATES; index++) begin
        state_q[index] <= RESET_STATES[index];
      end
    end else if (state_write) begin
      state_q[wr_state_index] <= state_written;
    end
  end

  // ===========================================================================
  // Commit state
  // ===========================================================================

  logic copy_q;
  logic done_q;
  logic old_busy;
  logic complete;
  logic done_clear;

  // the copy left behind by the last commit
  always_comb begin
    old_busy = 1'b0;
    for (int unsigned port = 0; port < inv_pkg::NUM_PORTS; port++) begin
      old_busy = old_busy || busy_i[port][!copy_q];
    end
  end

  assign complete   = pending_q && !old_busy;
  assign done_clear = reg_wr_valid_i && wr_status && reg_wr_data_i[GRAPH_DONE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q    <= 1'b0;
      pending_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      if (commit) begin
        copy_q    <= !copy_q;
        pending_q <= 1'b1;
      end else if (complete) begin
        pending_q <= 1'b0;
      end
      // a completion in the cycle of the clear leaves done set
      done_q <= (done_q && !done_clear) || complete;
    end
  end

  assign copy_o = copy_q;
  assign done_o = done_q;

  // ===========================================================================
  // Graph copies
  // ===========================================================================

  inv_parse_graph_t [GRAPH_COPIES-1:0] graph_q;
  inv_parse_graph_t                    active_graph;
  inv_parse_state_t                    trans_next;
  logic                                shadow_write;

  assign shadow_write = reg_wr_valid_i && !pending_q;
  assign trans_next   = states[reg_wr_data_i[TRANS_NEXT_STATE+:PARSE_STATE_W]];

  for (genvar copy = 0; copy < GRAPH_COPIES; copy++) begin : g_copy
    localparam logic COPY = (copy == 1);

    logic shadow;
    logic load;

    assign shadow = copy_q != COPY;
    assign load   = complete && shadow;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        graph_q[copy] <= RESET_GRAPH;
      end else if (load) begin
        graph_q[copy] <= graph_q[copy_q];
      end else if (shadow_write && shadow) begin
        if (wr_tpid) begin
          graph_q[copy].tpid[wr_tpid_index]        <= reg_wr_data_i[TPID_VALUE+:16];
          graph_q[copy].tpid_enable[wr_tpid_index] <= reg_wr_data_i[TPID_ENABLE];
        end

        // a new state entry goes into every transition that selects it
        if (state_write) begin
          for (int unsigned index = 0; index < PARSE_TRANSITIONS; index++) begin
            if (graph_q[copy].trans[index].action.next_state == wr_state_index) begin
              graph_q[copy].trans[index].action.next <= state_written;
            end
          end
        end

        if (wr_trans) begin
          case (wr_trans_field)
            F_VALUE: begin
              graph_q[copy].trans[wr_trans_index].value.lookahead <= reg_wr_data_i;
            end
            F_MASK: begin
              graph_q[copy].trans[wr_trans_index].mask.lookahead <= reg_wr_data_i;
            end
            F_STATE: begin
              graph_q[copy].trans[wr_trans_index].valid <= reg_wr_data_i[TRANS_VALID];
              graph_q[copy].trans[wr_trans_index].value.state <=
                  reg_wr_data_i[TRANS_STATE_VALUE+:PARSE_STATE_W];
              graph_q[copy].trans[wr_trans_index].mask.state <=
                  reg_wr_data_i[TRANS_STATE_MASK+:PARSE_STATE_W];
            end
            default: begin
              graph_q[copy].trans[wr_trans_index].action.next_state <=
                  reg_wr_data_i[TRANS_NEXT_STATE+:PARSE_STATE_W];
              graph_q[copy].trans[wr_trans_index].action.last <= reg_wr_data_i[TRANS_LAST];
              graph_q[copy].trans[wr_trans_index].action.malformed <=
                  reg_wr_data_i[TRANS_MALFORMED];
              graph_q[copy].trans[wr_trans_index].action.user <=
                  reg_wr_data_i[TRANS_USER+:USER_FLAGS];
              graph_q[copy].trans[wr_trans_index].action.next <= trans_next;
            end
          endcase
        end
      end
    end
  end

  assign graph_o = graph_q;
  assign active_graph = graph_q[copy_q];

  // ===========================================================================
  // Read mux
  // ===========================================================================

  // during a pending commit the committed copy is the graph written last
  logic                                read_copy;
  inv_parse_graph_t                    read_graph;
  inv_parse_state_t                    read_state;
  inv_parse_trans_t                    read_trans;
  logic             [TPID_INDEX_W-1:0] rd_tpid_index;
  logic             [     FIELD_W-1:0] rd_trans_field;
  logic             [            31:0] status_value;

  assign read_copy      = pending_q ? copy_q : !copy_q;
  assign read_graph     = graph_q[read_copy];
  assign rd_tpid_index  = reg_rd_addr_i[2+:TPID_INDEX_W];
  assign read_state     = states[reg_rd_addr_i[STATE_SHIFT+:PARSE_STATE_W]];
  assign read_trans     = read_graph.trans[reg_rd_addr_i[TRANS_SHIFT+:TRANS_INDEX_W]];
  assign rd_trans_field = reg_rd_addr_i[2+:FIELD_W];

  always_comb begin
    status_value                = '0;
    status_value[GRAPH_PENDING] = pending_q;
    status_value[GRAPH_DONE]    = done_q;
    status_value[GRAPH_COPY]    = copy_q;
  end

  always_comb begin
    reg_rd_data_o  = '0;
    reg_rd_error_o = 1'b0;
    if (word_t'(reg_rd_addr_i >> 2) == W_STATUS) begin
      reg_rd_data_o = status_value;
    end else if (is_tpid(reg_rd_addr_i)) begin
      reg_rd_data_o[TPID_VALUE+:16] = read_graph.tpid[rd_tpid_index];
      reg_rd_data_o[TPID_ENABLE]    = read_graph.tpid_enable[rd_tpid_index];
    end else if (is_state(reg_rd_addr_i)) begin
      if (reg_rd_addr_i[2]) begin
        reg_rd_data_o[STATE_LENGTH_MASK+:8]               = read_state.length_mask;
        reg_rd_data_o[STATE_LENGTH_BASE+1+:LENGTH_BASE_W] = read_state.length_base;
      end else begin
        reg_rd_data_o[STATE_KIND+:3]                = read_state.kind;
        reg_rd_data_o[STATE_LOOK_A+1+:LOOK_AT_W]    = read_state.look_a;
        reg_rd_data_o[STATE_LOOK_B+1+:LOOK_AT_W]    = read_state.look_b;
        reg_rd_data_o[STATE_LENGTH_AT+:LENGTH_AT_W] = read_state.length_at;
        reg_rd_data_o[STATE_LENGTH_BY_8]            = read_state.length_by_8;
      end
    end else if (is_trans(reg_rd_addr_i)) begin
      case (rd_trans_field)
        F_VALUE: reg_rd_data_o = read_trans.value.lookahead;
        F_MASK:  reg_rd_data_o = read_trans.mask.lookahead;
        F_STATE: begin
          reg_rd_data_o[TRANS_VALID]                      = read_trans.valid;
          reg_rd_data_o[TRANS_STATE_VALUE+:PARSE_STATE_W] = read_trans.value.state;
          reg_rd_data_o[TRANS_STATE_MASK+:PARSE_STATE_W]  = read_trans.mask.state;
        end
        default: begin
          reg_rd_data_o[TRANS_NEXT_STATE+:PARSE_STATE_W] = read_trans.action.next_state;
          reg_rd_data_o[TRANS_LAST]                      = read_trans.action.last;
          reg_rd_data_o[TRANS_MALFORMED]                 = read_trans.action.malformed;
          reg_rd_data_o[TRANS_USER+:USER_FLAGS]          = read_trans.action.user;
        end
      endcase
    end else if (word_t'(reg_rd_addr_i >> 2) != W_CTRL) begin
      reg_rd_error_o = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `INV_ASSERT_INIT(graph_tables_aligned, TABLES_ALIGNED)
  `INV_ASSERT_INIT(graph_two_copies, GRAPH_COPIES == 2)
  `INV_ASSERT_INIT(
      graph_field_layout,
      (TRANS_VALUE == 0) && (TRANS_MASK == 4) && (TRANS_STATE == 8) && (TRANS_ACTION == 12) && (STATE_B == 4) && (TPID_REGS == TPIDS))

  `INV_ASSERT(graph_commit_flips, commit |=> (copy_q != $past(copy_q)) && pending_q)
  `INV_ASSERT(graph_copy_holds, !commit |=> $stable(copy_q))
  `INV_ASSERT_NEVER(graph_commit_while_pending, commit && pending_q)
  `INV_ASSERT(graph_done_after_busy, $rose(done_q) |-> $past(pending_q && !old_busy))
  `INV_ASSERT(graph_pending_falls_at_done, $fell(pending_q) |-> done_q)
  `INV_ASSERT(graph_refused_changes_nothing, (reg_wr_valid_i && reg_wr_error_o) |=> $stable
                                             (state_q) && $stable(copy_q) && $stable(active_graph))
  `INV_ASSERT_KNOWN(graph_copy_known, copy_o)
  `INV_ASSERT_KNOWN(graph_done_known, done_o)
  `INV_ASSERT_KNOWN(graph_busy_known, busy_i)

  logic [GRAPH_COPIES-1:0][inv_pkg::NUM_PORTS-1:0] busy_of;

  for (genvar copy = 0; copy < GRAPH_COPIES; copy++) begin : g_copy_checks
    for (genvar port = 0; port < inv_pkg::NUM_PORTS; port++) begin : g_port
      assign busy_of[copy][port] = busy_i[port][copy];
    end

    // the copy in use, or one that a frame still holds, is never written
    `INV_ASSERT(graph_active_stable, (copy_q == (copy == 1)) |=> $stable(graph_q[copy]))
    `INV_ASSERT(graph_busy_stable, |busy_of[copy] |=> $stable(graph_q[copy]))
  end

  // the folded entry of every transition of the register copy matches the
  // state table
  for (genvar index = 0; index < PARSE_TRANSITIONS; index++) begin : g_fold_checks
    `INV_ASSERT(
        graph_fold_matches,
        read_graph.trans[index].action.next == states[read_graph.trans[index].action.next_state])
  end

endmodule
