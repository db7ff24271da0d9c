// =============================================================================
// inv_graph_pkg.sv : parse graphs as the host writes them
// =============================================================================

package inv_graph_pkg;

  import inv_reg_pkg::*;

  localparam int unsigned GRAPH_STATES = 32;
  localparam int unsigned GRAPH_TRANSITIONS = 64;
  localparam int unsigned GRAPH_TPIDS = 4;

  // header kinds of the parse graph
  localparam logic [2:0] KIND_SKIP = 3'd0;
  localparam logic [2:0] KIND_IPV4 = 3'd1;
  localparam logic [2:0] KIND_IPV6 = 3'd2;
  localparam logic [2:0] KIND_FRAG = 3'd3;
  localparam logic [2:0] KIND_PORTS = 3'd4;
  localparam logic [2:0] KIND_ICMP = 3'd5;
  localparam logic [2:0] KIND_TUNNEL = 3'd6;
  localparam logic [2:0] KIND_L2 = 3'd7;

  typedef struct {
    logic [2:0] kind;
    logic [5:0] look_a;
    logic [5:0] look_b;
    logic [3:0] length_at;
    logic [7:0] length_mask;
    logic       length_by_8;
    logic [7:0] length_base;
  } graph_state_t;

  typedef struct {
    logic        valid;
    logic [4:0]  state_value;
    logic [4:0]  state_mask;
    logic [31:0] value;
    logic [31:0] mask;
    logic [4:0]  next_state;
    logic        last;
    logic        malformed;
    logic [2:0]  user;
  } graph_trans_t;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
  } graph_write_t;

  // ===========================================================================
  // Register encoding
  // ===========================================================================
  function automatic logic [11:0] state_addr(input int unsigned index, input bit word_b);
    return REG_STATE0_A + 12'(STATE_STRIDE * index) + (word_b ? STATE_B : STATE_A);
  endfunction

  function automatic logic [11:0] trans_addr(input int unsigned index, input logic [11:0] word);
    return REG_TRANS0_VALUE + 12'(TRANS_STRIDE * index) + word;
  endfunction

  function automatic logic [31:0] state_word_a(input graph_state_t entry);
    logic [31:0] word;
    word = '0;
    word[STATE_KIND+:3] = entry.kind;
    word[STATE_LOOK_A+:6] = entry.look_a;
    word[STATE_LOOK_B+:6] = entry.look_b;
    word[STATE_LENGTH_AT+:4] = entry.length_at;
    word[STATE_LENGTH_BY_8] = entry.length_by_8;
    return word;
  endfunction

  function automatic logic [31:0] state_word_b(input graph_state_t entry);
    logic [31:0] word;
    word = '0;
    word[STATE_LENGTH_MASK+:8] = entry.length_mask;
    word[STATE_LENGTH_BASE+:8] = entry.length_base;
    return word;
  endfunction

  function automatic logic [31:0] trans_word_state(input graph_trans_t entry);
    logic [31:0] word;
    word = '0;
    word[TRANS_STATE_VALUE+:5] = entry.state_value;
    word[TRANS_STATE_MASK+:5] = entry.state_mask;
    word[TRANS_VALID] = entry.valid;
    return word;
  endfunction

  function automatic logic [31:0] trans_word_action(input graph_trans_t entry);
    logic [31:0] word;
    word = '0;
    word[TRANS_NEXT_STATE+:5] = entry.next_state;
    word[TRANS_LAST] = entry.last;
    word[TRANS_MALFORMED] = entry.malformed;
    word[TRANS_USER+:3] = entry.user;
    return word;
  endfunction

  // ===========================================================================
  // Graph
  // ===========================================================================
  class inv_graph;
    logic         [15:0] tpid       [GRAPH_TPIDS];
    logic                tpid_enable[GRAPH_TPIDS];
    graph_state_t        states     [GRAPH_STATES];
    graph_trans_t        trans      [GRAPH_TRANSITIONS];

    function new();
      foreach (tpid[idx]) begin
        tpid[idx] = '0;
        tpid_enable[idx] = 1'b0;
      end
      foreach (states[idx]) states[idx] = '{default: '0};
      foreach (trans[idx]) trans[idx] = '{default: '0};
      states[0].kind = KIND_L2;
    endfunction

    function void set_state(int unsigned index, logic [2:0] kind, int unsigned look_a,
                            int unsigned look_b, int unsigned length_at,
                            logic [7:0] length_mask, bit length_by_8, int unsigned length_base);
      states[index].kind        = kind;
      states[index].look_a      = 6'(look_a);
      states[index].look_b      = 6'(look_b);
      states[index].length_at   = 4'(length_at);
      states[index].length_mask = length_mask;
      states[index].length_by_8 = length_by_8;
      states[index].length_base = 8'(length_base);
    endfunction

    function void set_trans(int unsigned index, int unsigned state_value,
                            int unsigned state_mask, logic [31:0] value, logic [31:0] mask,
                            int unsigned next_state, bit last = 1'b0, bit malformed = 1'b0,
                            logic [2:0] user = 3'd0);
      trans[index].valid       = 1'b1;
      trans[index].state_value = 5'(state_value);
      trans[index].state_mask  = 5'(state_mask);
      trans[index].value       = value;
      trans[index].mask        = mask;
      trans[index].next_state  = 5'(next_state);
      trans[index].last        = last;
      trans[index].malformed   = malformed;
      trans[index].user        = user;
    endfunction

    function inv_graph copy();
      inv_graph other;
      other = new();
      other.tpid = tpid;
      other.tpid_enable = tpid_enable;
      other.states = states;
      other.trans = trans;
      return other;
    endfunction

    // every register of the graph but the read-only state 0, in address order
    function void registers(ref graph_write_t list[$]);
      list.delete();
      for (int idx = 0; idx < GRAPH_TPIDS; idx++) begin
        list.push_back('{REG_TPID0 + 12'(4 * idx), {15'h0, tpid_enable[idx], tpid[idx]}});
      end
      for (int idx = 1; idx < GRAPH_STATES; idx++) begin
        list.push_back('{state_addr(idx, 1'b0), state_word_a(states[idx])});
        list.push_back('{state_addr(idx, 1'b1), state_word_b(states[idx])});
      end
      for (int idx = 0; idx < GRAPH_TRANSITIONS; idx++) begin
        list.push_back('{trans_addr(idx, TRANS_VALUE), trans[idx].value});
        list.push_back('{trans_addr(idx, TRANS_MASK), trans[idx].mask});
        list.push_back('{trans_addr(idx, TRANS_STATE), trans_word_state(trans[idx])});
        list.push_back('{trans_addr(idx, TRANS_ACTION), trans_word_action(trans[idx])});
      end
    endfunction

    // the writes that turn graph have into this one
    function void changes_from(inv_graph have, ref graph_write_t list[$]);
      graph_write_t want_regs[$];
      graph_write_t have_regs[$];
      registers(want_regs);
      have.registers(have_regs);
      list.delete();
      foreach (want_regs[idx]) begin
        if (want_regs[idx].data != have_regs[idx].data) list.push_back(want_regs[idx]);
      end
    endfunction
  endclass

  // ===========================================================================
  // Graphs of the specification
  // ===========================================================================
  // next headers of the IPv6 dispatch, with the state each leads to
  localparam int unsigned DISPATCH = 8;
  localparam logic [7:0] DISPATCH_NH[DISPATCH] = '{8'd0, 8'd43, 8'd60, 8'd44, 8'd51, 8'd6, 8'd17,
                                                   8'd58};
  localparam int unsigned DISPATCH_TO[DISPATCH] = '{6, 6, 6, 8, 7, 2, 3, 4};

  function automatic inv_graph reset_graph();
    inv_graph graph;
    graph = new();
    graph.tpid[0] = 16'h8100;
    graph.tpid_enable[0] = 1'b1;
    graph.tpid[1] = 16'h88A8;
    graph.tpid_enable[1] = 1'b1;
    graph.set_state(1, KIND_IPV4, 6, 8, 0, 8'h0F, 1'b0, 0);
    graph.set_state(2, KIND_PORTS, 0, 2, 0, 8'h00, 1'b0, 20);
    graph.set_state(3, KIND_PORTS, 2, 0, 0, 8'h00, 1'b0, 8);
    graph.set_state(4, KIND_ICMP, 0, 0, 0, 8'h00, 1'b0, 4);
    graph.set_trans(0, 0, 5'h1F, 32'h0800_0000, 32'hFFFF_0000, 1);
    graph.set_trans(1, 1, 5'h1F, 32'h0000_0006, 32'h1FFF_00FF, 2);
    graph.set_trans(2, 1, 5'h1F, 32'h0000_0011, 32'h1FFF_00FF, 3);
    graph.set_trans(3, 1, 5'h1F, 32'h0000_0001, 32'h1FFF_00FF, 4);
    return graph;
  endfunction

  function automatic inv_graph ipv6_vxlan_graph();
    inv_graph graph;
    graph = reset_graph();
    graph.set_state(5, KIND_IPV6, 6, 0, 0, 8'h00, 1'b0, 40);
    graph.set_state(6, KIND_SKIP, 0, 0, 1, 8'hFF, 1'b1, 8);
    graph.set_state(7, KIND_SKIP, 0, 0, 1, 8'hFF, 1'b0, 8);
    graph.set_state(8, KIND_FRAG, 0, 2, 0, 8'h00, 1'b0, 8);
    graph.set_state(9, KIND_TUNNEL, 0, 0, 0, 8'h00, 1'b0, 8);
    graph.set_trans(4, 0, 5'h1F, 32'h86DD_0000, 32'hFFFF_0000, 5);
    for (int idx = 0; idx < DISPATCH; idx++) begin
      graph.set_trans(5 + idx, 5, 5'h1F, {DISPATCH_NH[idx], 24'h0}, 32'hFF00_0000,
                      DISPATCH_TO[idx]);
      graph.set_trans(13 + idx, 6, 5'h1E, {DISPATCH_NH[idx], 24'h0}, 32'hFF00_0000,
                      DISPATCH_TO[idx]);
      graph.set_trans(21 + idx, 8, 5'h1F, {DISPATCH_NH[idx], 24'h0}, 32'hFF00_FFF8,
                      DISPATCH_TO[idx]);
    end
    graph.set_trans(29, 3, 5'h1F, 32'h12B5_0000, 32'hFFFF_0000, 9);
    graph.set_trans(30, 9, 5'h1F, 32'h0800_0000, 32'h0800_0000, 0);
    return graph;
  endfunction

endpackage
