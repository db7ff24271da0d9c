// =============================================================================
// tb_fce_nic_graph.svh : parse graph registers, commits and custom graphs
// =============================================================================

// =============================================================================
// Graph images
// =============================================================================
// A graph as the host writes it, field by field. Words read back as the
// register layout of the specification gives them, with the reserved bits
// and bit 0 of look_a, look_b and length_base at 0.
localparam int unsigned GRAPH_STATES = 32;
localparam int unsigned GRAPH_TRANSITIONS = 64;
localparam int unsigned GRAPH_TPIDS = 4;
localparam logic [1:0] RESP_OK = 2'b00;
localparam logic [1:0] RESP_SLVERR = 2'b10;
// a commit completes at most COMMIT_BOUND cycles after its bvalid, and a
// frame leaves stage 10 ten cycles after its first beat
localparam int unsigned COMMIT_BOUND = 12;
localparam int unsigned LAST_STAGE = 10;
localparam logic [31:0] GRAPH_STATUS_FIELDS = 32'h0000_0003;

class graph_image;
  string name;
  logic [15:0] tpid[GRAPH_TPIDS];
  bit tpid_en[GRAPH_TPIDS];
  bit [2:0] kind[GRAPH_STATES];
  bit [5:0] look_a[GRAPH_STATES];
  bit [5:0] look_b[GRAPH_STATES];
  bit [3:0] length_at[GRAPH_STATES];
  bit [7:0] length_mask[GRAPH_STATES];
  bit by_8[GRAPH_STATES];
  bit [7:0] length_base[GRAPH_STATES];
  bit valid[GRAPH_TRANSITIONS];
  bit [4:0] state_value[GRAPH_TRANSITIONS];
  bit [4:0] state_mask[GRAPH_TRANSITIONS];
  bit [31:0] value[GRAPH_TRANSITIONS];
  bit [31:0] mask[GRAPH_TRANSITIONS];
  bit [4:0] next_state[GRAPH_TRANSITIONS];
  bit last[GRAPH_TRANSITIONS];
  bit malformed[GRAPH_TRANSITIONS];
  bit [2:0] user[GRAPH_TRANSITIONS];
  // the same graph in the model's form, made when first needed
  inv_graph model_graph;

  function new(string text);
    name = text;
    foreach (tpid[idx]) begin
      tpid[idx] = '0;
      tpid_en[idx] = 1'b0;
    end
    for (int state = 0; state < GRAPH_STATES; state++) set_state(state, 0, 0, 0, 0, 0, 0, 0);
    for (int entry = 0; entry < GRAPH_TRANSITIONS; entry++) clear_trans(entry);
    kind[0] = 3'd7;
  endfunction

  function void set_state(int unsigned state, int unsigned kind_in, int unsigned look_a_in,
                          int unsigned look_b_in, int unsigned length_at_in,
                          int unsigned length_mask_in, bit by_8_in, int unsigned length_base_in);
    model_graph        = null;
    kind[state]        = 3'(kind_in);
    look_a[state]      = 6'(look_a_in);
    look_b[state]      = 6'(look_b_in);
    length_at[state]   = 4'(length_at_in);
    length_mask[state] = 8'(length_mask_in);
    by_8[state]        = by_8_in;
    length_base[state] = 8'(length_base_in);
  endfunction

  function void set_trans(int unsigned entry, int unsigned state, int unsigned state_mask_in,
                          bit [31:0] value_in, bit [31:0] mask_in, int unsigned next,
                          bit last_in = 1'b0, bit malformed_in = 1'b0, bit [2:0] user_in = 3'h0);
    model_graph        = null;
    valid[entry]       = 1'b1;
    state_value[entry] = 5'(state);
    state_mask[entry]  = 5'(state_mask_in);
    value[entry]       = value_in;
    mask[entry]        = mask_in;
    next_state[entry]  = 5'(next);
    last[entry]        = last_in;
    malformed[entry]   = malformed_in;
    user[entry]        = user_in;
  endfunction

  function void clear_trans(int unsigned entry);
    model_graph        = null;
    valid[entry]       = 1'b0;
    state_value[entry] = '0;
    state_mask[entry]  = '0;
    value[entry]       = '0;
    mask[entry]        = '0;
    next_state[entry]  = '0;
    last[entry]        = 1'b0;
    malformed[entry]   = 1'b0;
    user[entry]        = '0;
  endfunction

  function void set_tpid(int unsigned index, logic [15:0] tpid_in, bit enable);
    model_graph = null;
    tpid[index]    = tpid_in;
    tpid_en[index] = enable;
  endfunction

  function graph_image copy(string text);
    graph_image other;
    other = new(text);
    other.tpid = tpid;
    other.tpid_en = tpid_en;
    other.kind = kind;
    other.look_a = look_a;
    other.look_b = look_b;
    other.length_at = length_at;
    other.length_mask = length_mask;
    other.by_8 = by_8;
    other.length_base = length_base;
    other.valid = valid;
    other.state_value = state_value;
    other.state_mask = state_mask;
    other.value = value;
    other.mask = mask;
    other.next_state = next_state;
    other.last = last;
    other.malformed = malformed;
    other.user = user;
    return other;
  endfunction

  // offsets of the registers that hold the graph, state 0 left out
  static function bit holds_graph(logic [ADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr >= REG_TPID0 && addr < REG_TPID0 + ADDR_W'(4 * GRAPH_TPIDS)) return 1'b1;
    if (addr >= REG_STATE0_A + ADDR_W'(STATE_STRIDE) &&
        addr < REG_STATE0_A + ADDR_W'(STATE_STRIDE * GRAPH_STATES)) begin
      return 1'b1;
    end
    return addr >= REG_TRANS0_VALUE &&
        addr < REG_TRANS0_VALUE + ADDR_W'(TRANS_STRIDE * GRAPH_TRANSITIONS);
  endfunction

  // the word a read of a graph offset returns
  function logic [31:0] word(logic [ADDR_W-1:0] addr);
    logic [31:0] data;
    int unsigned index;
    data = '0;
    if (addr >= REG_TPID0 && addr < REG_TPID0 + ADDR_W'(4 * GRAPH_TPIDS)) begin
      index = (addr - REG_TPID0) / 4;
      data[TPID_VALUE+:16] = tpid[index];
      data[TPID_ENABLE] = tpid_en[index];
    end else if (addr >= REG_STATE0_A &&
                 addr < REG_STATE0_A + ADDR_W'(STATE_STRIDE * GRAPH_STATES)) begin
      index = (addr - REG_STATE0_A) / STATE_STRIDE;
      if (index == 0) begin
        if (addr[2] == 1'b0) data[STATE_KIND+:3] = 3'd7;
      end else if (addr[2] == 1'b0) begin
        data[STATE_KIND+:3] = kind[index];
        data[STATE_LOOK_A+:6] = {look_a[index][5:1], 1'b0};
        data[STATE_LOOK_B+:6] = {look_b[index][5:1], 1'b0};
        data[STATE_LENGTH_AT+:4] = length_at[index];
        data[STATE_LENGTH_BY_8] = by_8[index];
      end else begin
        data[STATE_LENGTH_MASK+:8] = length_mask[index];
        data[STATE_LENGTH_BASE+:8] = {length_base[index][7:1], 1'b0};
      end
    end else if (addr >= REG_TRANS0_VALUE &&
                 addr < REG_TRANS0_VALUE + ADDR_W'(TRANS_STRIDE * GRAPH_TRANSITIONS)) begin
      index = (addr - REG_TRANS0_VALUE) / TRANS_STRIDE;
      case (addr[3:2])
        2'd0: data = value[index];
        2'd1: data = mask[index];
        2'd2: begin
          data[TRANS_STATE_VALUE+:5] = state_value[index];
          data[TRANS_STATE_MASK+:5]  = state_mask[index];
          data[TRANS_VALID]          = valid[index];
        end
        default: begin
          data[TRANS_NEXT_STATE+:5] = next_state[index];
          data[TRANS_LAST]          = last[index];
          data[TRANS_MALFORMED]     = malformed[index];
          data[TRANS_USER+:3]       = user[index];
        end
      endcase
    end
    return data;
  endfunction

  // what a write of a graph register leaves in the shadow
  function void take_word(logic [ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned index;
    if (!holds_graph(addr)) return;
    model_graph = null;
    if (addr < REG_STATE0_A) begin
      index = (addr - REG_TPID0) / 4;
      tpid[index] = data[TPID_VALUE+:16];
      tpid_en[index] = data[TPID_ENABLE];
    end else if (addr < REG_TRANS0_VALUE) begin
      index = (addr - REG_STATE0_A) / STATE_STRIDE;
      if (addr[2] == 1'b0) begin
        kind[index] = data[STATE_KIND+:3];
        look_a[index] = {data[STATE_LOOK_A+1+:5], 1'b0};
        look_b[index] = {data[STATE_LOOK_B+1+:5], 1'b0};
        length_at[index] = data[STATE_LENGTH_AT+:4];
        by_8[index] = data[STATE_LENGTH_BY_8];
      end else begin
        length_mask[index] = data[STATE_LENGTH_MASK+:8];
        length_base[index] = {data[STATE_LENGTH_BASE+1+:7], 1'b0};
      end
    end else begin
      index = (addr - REG_TRANS0_VALUE) / TRANS_STRIDE;
      case (addr[3:2])
        2'd0: value[index] = data;
        2'd1: mask[index] = data;
        2'd2: begin
          state_value[index] = data[TRANS_STATE_VALUE+:5];
          state_mask[index]  = data[TRANS_STATE_MASK+:5];
          valid[index]       = data[TRANS_VALID];
        end
        default: begin
          next_state[index] = data[TRANS_NEXT_STATE+:5];
          last[index]       = data[TRANS_LAST];
          malformed[index]  = data[TRANS_MALFORMED];
          user[index]       = data[TRANS_USER+:3];
        end
      endcase
    end
  endfunction

  function inv_graph to_model();
    if (model_graph == null) begin
      model_graph = new();
      for (
          int offset = REG_TPID0;
          offset < REG_TRANS0_VALUE + TRANS_STRIDE * GRAPH_TRANSITIONS;
          offset += 4
      ) begin
        if (holds_graph(ADDR_W'(offset))) begin
          void'(graph_apply_write(model_graph, 12'(offset), word(ADDR_W'(offset))));
        end
      end
    end
    return model_graph;
  endfunction

  function bit same(graph_image other);
    for (
        int offset = REG_TPID0;
        offset < REG_TRANS0_VALUE + TRANS_STRIDE * GRAPH_TRANSITIONS;
        offset += 4
    ) begin
      if (holds_graph(
              ADDR_W'(offset)
          ) && word(
              ADDR_W'(offset)
          ) != other.word(
              ADDR_W'(offset)
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
endclass

// Graphs of the specification. Kinds: 0 skip, 1 IPv4, 2 IPv6, 3 IPv6
// fragment, 4 ports, 5 ICMP-like, 6 tunnel, 7 L2.
function automatic graph_image reset_image();
  graph_image graph;
  graph = new("reset");
  graph.set_tpid(0, 16'h8100, 1'b1);
  graph.set_tpid(1, 16'h88A8, 1'b1);
  graph.set_state(1, 1, 6, 8, 0, 8'h0F, 1'b0, 0);
  graph.set_state(2, 4, 0, 2, 0, 8'h00, 1'b0, 20);
  graph.set_state(3, 4, 2, 0, 0, 8'h00, 1'b0, 8);
  graph.set_state(4, 5, 0, 0, 0, 8'h00, 1'b0, 4);
  graph.set_trans(0, 0, 5'h1F, 32'h0800_0000, 32'hFFFF_0000, 1);
  graph.set_trans(1, 1, 5'h1F, 32'h0000_0006, 32'h1FFF_00FF, 2);
  graph.set_trans(2, 1, 5'h1F, 32'h0000_0011, 32'h1FFF_00FF, 3);
  graph.set_trans(3, 1, 5'h1F, 32'h0000_0001, 32'h1FFF_00FF, 4);
  return graph;
endfunction

// eight entries from first on, one for each next header of the IPv6 list
function automatic void ipv6_dispatch(graph_image graph, int unsigned first, int unsigned state,
                                      int unsigned state_mask, bit [31:0] mask);
  bit [7:0] header[8];
  int unsigned next[8];
  header = '{8'd0, 8'd43, 8'd60, 8'd44, 8'd51, 8'd6, 8'd17, 8'd58};
  next   = '{6, 6, 6, 8, 7, 2, 3, 4};
  for (int idx = 0; idx < 8; idx++) begin
    graph.set_trans(first + idx, state, state_mask, {header[idx], 24'h0}, mask, next[idx]);
  end
endfunction

function automatic graph_image vxlan_image();
  graph_image graph;
  graph = reset_image();
  graph.name = "IPv6 and VXLAN";
  graph.set_state(5, 2, 6, 0, 0, 8'h00, 1'b0, 40);
  graph.set_state(6, 0, 0, 0, 1, 8'hFF, 1'b1, 8);
  graph.set_state(7, 0, 0, 0, 1, 8'hFF, 1'b0, 8);
  graph.set_state(8, 3, 0, 2, 0, 8'h00, 1'b0, 8);
  graph.set_state(9, 6, 0, 0, 0, 8'h00, 1'b0, 8);
  graph.set_trans(4, 0, 5'h1F, 32'h86DD_0000, 32'hFFFF_0000, 5);
  ipv6_dispatch(graph, 5, 5, 5'h1F, 32'hFF00_0000);
  ipv6_dispatch(graph, 13, 6, 5'h1E, 32'hFF00_0000);
  ipv6_dispatch(graph, 21, 8, 5'h1F, 32'hFF00_FFF8);
  graph.set_trans(29, 3, 5'h1F, 32'h12B5_0000, 32'hFFFF_0000, 9);
  graph.set_trans(30, 9, 5'h1F, 32'h0800_0000, 32'h0800_0000, 0);
  return graph;
endfunction

// GENEVE on UDP 6081 beside VXLAN, with its length from the option length
// (byte 0 bits 5:0, in 4-byte words, plus 8) and Ethernet as its protocol
// type, TPID2 0x9100 enabled, and a skip state for the IPv6 extension
// headers that the chain passes through on both sides of the tunnel
localparam int unsigned GENEVE_STATE = 10;
localparam logic [15:0] TPID_THIRD = 16'h9100;

function automatic graph_image geneve_image();
  graph_image graph;
  graph = vxlan_image();
  graph.name = "GENEVE";
  graph.set_tpid(2, TPID_THIRD, 1'b1);
  graph.set_state(GENEVE_STATE, 6, 2, 0, 0, 8'h3F, 1'b0, 8);
  graph.set_trans(31, 3, 5'h1F, 32'h17C1_0000, 32'hFFFF_0000, GENEVE_STATE);
  graph.set_trans(32, GENEVE_STATE, 5'h1F, 32'h6558_0000, 32'hFFFF_0000, 0);
  return graph;
endfunction

// The reset graph with user flags on the Ethernet and TCP entries, IPv4
// protocol 47 marked malformed, UDP ended after its IPv4 header by last,
// and a TCP entry for destination port 443 with last and user flags.
localparam logic [2:0] USER_L2 = 3'b001;
localparam logic [2:0] USER_TCP = 3'b100;
localparam logic [2:0] USER_UDP = 3'b010;
localparam logic [2:0] USER_GRE = 3'b010;
localparam logic [2:0] USER_HTTPS = 3'b011;

function automatic graph_image user_flags_image();
  graph_image graph;
  graph = reset_image();
  graph.name = "user flags";
  graph.set_trans(0, 0, 5'h1F, 32'h0800_0000, 32'hFFFF_0000, 1, 1'b0, 1'b0, USER_L2);
  graph.set_trans(1, 1, 5'h1F, 32'h0000_0006, 32'h1FFF_00FF, 2, 1'b0, 1'b0, USER_TCP);
  graph.set_trans(2, 1, 5'h1F, 32'h0000_0011, 32'h1FFF_00FF, 3, 1'b1, 1'b0, USER_UDP);
  graph.set_trans(4, 1, 5'h1F, 32'h0000_002F, 32'h1FFF_00FF, 5, 1'b0, 1'b1, USER_GRE);
  graph.set_trans(5, 2, 5'h1F, 32'h0000_01BB, 32'h0000_FFFF, 0, 1'b1, 1'b0, USER_HTTPS);
  return graph;
endfunction

// =============================================================================
// Expected keys
// =============================================================================
function automatic inv_key_t graph_key(graph_image graph, byte_q_t data, int unsigned port);
  inv_parse_t parsed;
  parsed = parse_frame_graph(data, port, graph.to_model());
  return parsed.key;
endfunction

// =============================================================================
// Frames
// =============================================================================
localparam int unsigned TUNNEL_NONE = 0;
localparam int unsigned TUNNEL_VXLAN = 1;
localparam int unsigned TUNNEL_GENEVE = 2;
localparam logic [15:0] ETYPE_IPV6 = 16'h86DD;
localparam logic [7:0] NH_HBH = 8'd0;
localparam logic [7:0] NH_DEST = 8'd60;
localparam logic [7:0] NH_FRAG = 8'd44;
localparam logic [7:0] NH_ICMP6 = 8'd58;
localparam logic [7:0] PROTO_GRE = 8'd47;

// one Ethernet frame's headers, outer or inner
typedef struct {
  bit [47:0]  eth_dst;
  bit [47:0]  eth_src;
  int         tags;
  bit [15:0]  tpid[2];
  bit [15:0]  tci[2];
  bit [15:0]  ether_type;   // used when ip is 0
  int         ip;           // 0, 4 or 6
  bit [7:0]   tos;
  bit [19:0]  label;
  bit [31:0]  v4_src;
  bit [31:0]  v4_dst;
  bit [127:0] v6_src;
  bit [127:0] v6_dst;
  int         ip_options;   // IPv4, bytes
  bit [7:0]   ext[$];       // IPv6 extension headers in order, by next header value
  bit [12:0]  frag_offset;
  bit [7:0]   proto;
  bit [15:0]  l4_src;
  bit [15:0]  l4_dst;
} graph_layer_t;

typedef struct {
  graph_layer_t outer;
  int           tunnel;
  bit [23:0]    vni;
  int           geneve_words;  // option length of a GENEVE header
  graph_layer_t inner;
} graph_flow_t;

function automatic graph_layer_t plain_layer(int unsigned seed, int ip, bit [7:0] proto);
  graph_layer_t layer;
  layer.eth_dst = {40'h02_00_00_00_20, 8'(seed)};
  layer.eth_src = {40'h02_00_00_00_30, 8'(seed)};
  layer.tags = 0;
  layer.tpid = '{TPID_CTAG, TPID_CTAG};
  layer.tci = '{16'(16'h2000 + seed), 16'(16'h0100 + seed)};
  layer.ether_type = 16'h88B5;
  layer.ip = ip;
  layer.tos = 8'(seed << 2);
  layer.label = 20'(20'h12340 + seed);
  layer.v4_src = {8'd10, 8'd1, 8'(seed >> 8), 8'(seed)};
  layer.v4_dst = {8'd10, 8'd2, 8'(seed >> 8), 8'(seed)};
  layer.v6_src = {32'h2001_0DB8, 32'h1, 48'h0, 16'(seed)};
  layer.v6_dst = {32'h2001_0DB8, 32'h2, 48'h0, 16'(seed)};
  layer.ip_options = 0;
  layer.ext.delete();
  layer.frag_offset = '0;
  layer.proto = proto;
  layer.l4_src = 16'(16'd40000 + seed);
  layer.l4_dst = 16'(16'd1000 + seed);
  return layer;
endfunction

function automatic void push_bytes(ref byte_q_t data, input bit [255:0] value, input int count);
  /* verilator no_inline_task */
  for (int idx = count - 1; idx >= 0; idx--) data.push_back(value[8*idx+:8]);
endfunction

// L4 header, with the tunnel bytes after a UDP header
function automatic byte_q_t l4_bytes(graph_layer_t layer, byte_q_t tunnel);
  /* verilator no_inline_task */
  byte_q_t data;
  case (layer.proto)
    PROTO_TCP: begin
      push_bytes(data, {layer.l4_src, layer.l4_dst, 32'h1, 32'h0, 16'h5010, 16'hFFFF, 32'h0}, 20);
    end
    PROTO_UDP: begin
      push_bytes(data, {layer.l4_src, layer.l4_dst, 16'(8 + tunnel.size()), 16'h0}, 8);
      foreach (tunnel[idx]) data.push_back(tunnel[idx]);
    end
    PROTO_ICMP, NH_ICMP6: push_bytes(data, {8'(layer.l4_src), 8'(layer.l4_dst), 16'h0, 32'h0}, 8);
    default: push_bytes(data, 64'h0123_4567_89AB_CDEF, 8);
  endcase
  return data;
endfunction

function automatic byte_q_t layer_bytes(graph_layer_t layer, byte_q_t tunnel);
  /* verilator no_inline_task */
  byte_q_t data;
  byte_q_t upper;
  upper = l4_bytes(layer, tunnel);
  push_bytes(data, {layer.eth_dst, layer.eth_src}, 12);
  for (int tag = 0; tag < layer.tags; tag++) push_bytes(data, {layer.tpid[tag], layer.tci[tag]}, 4);
  if (layer.ip == 4) begin
    int start;
    int header;
    push_bytes(data, ETYPE_IPV4, 2);
    start  = data.size();
    header = 20 + layer.ip_options;
    push_bytes(data, {4'd4, 4'(header / 4), layer.tos, 16'(header + upper.size())}, 4);
    push_bytes(data, {16'h1234, 3'b000, layer.frag_offset, 8'd64, layer.proto, 16'h0}, 8);
    push_bytes(data, {layer.v4_src, layer.v4_dst}, 8);
    for (int idx = 0; idx < layer.ip_options; idx++) data.push_back(8'h01);
    put16(data, start + 10, ipv4_header_checksum(data, start, header));
  end else if (layer.ip == 6) begin
    bit [7:0] next;
    int ext_bytes;
    push_bytes(data, ETYPE_IPV6, 2);
    ext_bytes = 8 * layer.ext.size();
    next = (layer.ext.size() != 0) ? layer.ext[0] : layer.proto;
    push_bytes(data, {4'd6, layer.tos, layer.label, 16'(ext_bytes + upper.size()), next, 8'd64}, 8);
    push_bytes(data, layer.v6_src, 16);
    push_bytes(data, layer.v6_dst, 16);
    foreach (layer.ext[idx]) begin
      next = (idx + 1 < layer.ext.size()) ? layer.ext[idx+1] : layer.proto;
      if (layer.ext[idx] == NH_FRAG) begin
        push_bytes(data, {next, 8'h0, layer.frag_offset, 2'b00, 1'b0, 32'hABCD_0001}, 8);
      end else begin
        push_bytes(data, {next, 8'h0, 48'h0104_0000_0000}, 8);
      end
    end
  end else begin
    push_bytes(data, layer.ether_type, 2);
  end
  foreach (upper[idx]) data.push_back(upper[idx]);
  return data;
endfunction

// whole frame, padded with a counting payload to at least length bytes
function automatic byte_q_t flow_bytes(graph_flow_t flow, int unsigned length);
  byte_q_t data;
  byte_q_t tunnel;
  if (flow.tunnel != TUNNEL_NONE) begin
    byte_q_t inner;
    inner = layer_bytes(flow.inner, tunnel);
    if (flow.tunnel == TUNNEL_VXLAN) begin
      push_bytes(tunnel, {8'h08, 24'h0, flow.vni, 8'h0}, 8);
    end else begin
      push_bytes(tunnel, {2'b00, 6'(flow.geneve_words), 8'h00, 16'h6558, flow.vni, 8'h0}, 8);
      for (int idx = 0; idx < 4 * flow.geneve_words; idx++) tunnel.push_back(8'(8'hC0 + idx));
    end
    foreach (inner[idx]) tunnel.push_back(inner[idx]);
  end
  data = layer_bytes(flow.outer, tunnel);
  while (data.size() < length || data.size() < FRAME_MIN_BYTES) data.push_back(8'(data.size()));
  return data;
endfunction

function automatic graph_flow_t tunnel_flow(int unsigned seed, int kind, int outer_ip, int inner_ip,
                                            bit [7:0] inner_proto);
  graph_flow_t flow;
  flow.outer = plain_layer(seed, outer_ip, PROTO_UDP);
  flow.outer.l4_dst = (kind == TUNNEL_VXLAN) ? 16'd4789 : 16'd6081;
  flow.tunnel = kind;
  flow.vni = 24'(24'h00A000 + seed);
  flow.geneve_words = 0;
  flow.inner = plain_layer(seed + 128, inner_ip, inner_proto);
  return flow;
endfunction

function automatic graph_flow_t simple_flow(int unsigned seed, int ip, bit [7:0] proto);
  graph_flow_t flow;
  flow.outer = plain_layer(seed, ip, proto);
  flow.tunnel = TUNNEL_NONE;
  flow.vni = '0;
  flow.geneve_words = 0;
  flow.inner = flow.outer;
  return flow;
endfunction

// =============================================================================
// Graph programming
// =============================================================================
// Graph in the shadow as written last, and the graph of every frame by the
// cycle of its first beat: commit_graph[i] is active from commit_cycle[i].
graph_image shadow_graph;
graph_image commit_graph[$];
longint commit_cycle[$];
inv_frame graph_frames[$];
// a read forked beside a write; module variables, because a forked process
// works on its own copies of the caller's automatic variables
inv_bus_req graph_forked_read;
bit graph_forked_done;
bit [31:0] graph_counts[2][NUM_COUNTERS];
inv_key_t graph_rule_keys[$];

function automatic void graph_history_reset(longint from);
  shadow_graph = reset_image();
  commit_graph.delete();
  commit_cycle.delete();
  commit_graph.push_back(reset_image());
  commit_cycle.push_back(from);
endfunction

function automatic graph_image graph_at(longint first_cycle);
  graph_image graph;
  graph = commit_graph[0];
  foreach (commit_cycle[idx]) if (first_cycle >= commit_cycle[idx]) graph = commit_graph[idx];
  return graph;
endfunction

task automatic graph_status(output logic [31:0] status);
  u_host.reg_read(REG_GRAPH_STATUS, status);
endtask

// the registers that differ from the shadow, written with OKAY expected
task automatic graph_load(input graph_image target);
  logic [1:0] resp;
  logic [31:0] status;
  longint start;
  start = cycle;
  do graph_status(status); while (status[GRAPH_PENDING] && cycle - start < 1000);
  check(!status[GRAPH_PENDING], $sformatf("GRAPH_STATUS %h, commit still pending", status));
  for (
      int offset = REG_TPID0;
      offset < REG_TRANS0_VALUE + TRANS_STRIDE * GRAPH_TRANSITIONS;
      offset += 4
  ) begin
    logic [ADDR_W-1:0] addr;
    addr = ADDR_W'(offset);
    if (!graph_image::holds_graph(addr) || target.word(addr) == shadow_graph.word(addr)) continue;
    u_host.u_master.write_resp(addr, target.word(addr), resp);
    check(resp == RESP_OK, $sformatf(
          "graph write %h to %h: response %0d", target.word(addr), addr, resp));
  end
  shadow_graph = target.copy(target.name);
endtask

// every graph register against a graph image
task automatic graph_compare(input graph_image graph, input string what);
  int unsigned wrong;
  wrong = 0;
  for (
      int offset = REG_TPID0;
      offset < REG_TRANS0_VALUE + TRANS_STRIDE * GRAPH_TRANSITIONS;
      offset += 4
  ) begin
    logic [ADDR_W-1:0] addr;
    logic [31:0] data;
    addr = ADDR_W'(offset);
    if (!u_host.mapped(addr, 2) || addr == REG_GRAPH_STATUS) continue;
    u_host.reg_read(addr, data);
    checks++;
    if (data != graph.word(addr)) begin
      wrong++;
      if (wrong <= 8) begin
        fail($sformatf(
             "%s: %s reads %h, %s graph gives %h",
             what,
             u_host.reg_name(
                 addr, 2
             ),
             data,
             graph.name,
             graph.word(
                 addr
             )
             ));
      end
    end
  end
  check(wrong == 0, $sformatf(
        "%s: %0d graph registers differ from the %s graph", what, wrong, graph.name));
endtask

// Commit the shadow. The commit is checked to complete within its bound,
// by irq_o with only the graph cause enabled and by a read of GRAPH_STATUS
// offered after the bound, and done is then cleared.
task automatic graph_commit(input string what, output longint response);
  logic [1:0] resp;
  logic [31:0] status;
  longint accepted;
  longint last_old;
  int unsigned rises;
  inv_bus_req status_read;
  rises = irq_rises.size();
  u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1, resp, accepted, response);
  check(resp == RESP_OK, $sformatf("%s: commit answered %0d", what, resp));
  commit_graph.push_back(shadow_graph.copy(shadow_graph.name));
  commit_cycle.push_back(response);
  last_old = -1;
  foreach (graph_frames[idx]) begin
    if (graph_frames[idx].first_cycle >= 0 && graph_frames[idx].first_cycle < response &&
        graph_frames[idx].first_cycle > last_old) begin
      last_old = graph_frames[idx].first_cycle;
    end
  end

  u_host.u_master.read_from(REG_GRAPH_STATUS, response + COMMIT_BOUND + 1, status_read);
  check((status_read.data & GRAPH_STATUS_FIELDS) == 32'h2 && status_read.resp == RESP_OK, $sformatf(
        "%s: GRAPH_STATUS %h offered %0d cycles after bvalid, done expected",
        what,
        status_read.data,
        status_read.offered - response
        ));
  while (cycle < response + COMMIT_BOUND + IRQ_DELAY + 2) @(posedge clk);
  check(irq_rises.size() == rises + 1, $sformatf(
        "%s: irq_o rose %0d times for one commit", what, irq_rises.size() - rises));
  if (irq_rises.size() > rises) begin
    longint rise;
    rise = irq_rises[rises];
    note($sformatf("%s: irq_o rose %0d cycles after bvalid", what, rise - response));
    check(rise >= accepted && rise <= response + COMMIT_BOUND + IRQ_DELAY, $sformatf(
          "%s: irq_o rose %0d cycles after bvalid, bound %0d",
          what,
          rise - response,
          COMMIT_BOUND + IRQ_DELAY
          ));
    check(last_old < 0 || rise >= last_old + LAST_STAGE, $sformatf(
          "%s: commit done at %0d, before the frame of %0d left stage %0d",
          what,
          rise,
          last_old,
          LAST_STAGE
          ));
  end

  // clear done
  u_host.reg_write(REG_GRAPH_STATUS, 32'h2);
  repeat (IRQ_DELAY) @(posedge clk);
  check(!irq, $sformatf("%s: irq_o high after done was cleared", what));
  graph_status(status);
  check((status & GRAPH_STATUS_FIELDS) == 0, $sformatf(
        "%s: GRAPH_STATUS %h after the clear", what, status));
endtask

// =============================================================================
// Rules and matching
// =============================================================================
// Frames of graph tests are checked here, apart from the release 1.0
// scoreboard, because their keys depend on the graph of each frame. Every
// expected key gets a ternary rule on all fields but in_port, forwarding to
// a queue of its own, so tuser and tdest show which graph parsed a frame.

function automatic inv_key_t port_free(inv_key_t key);
  key.in_port = '0;
  return key;
endfunction

function automatic inv_key_t port_free_mask();
  inv_key_t mask;
  mask = full_mask();
  mask.in_port = '0;
  return mask;
endfunction

task automatic graph_rule(input inv_key_t key);
  inv_cmd_rec rec;
  foreach (graph_rule_keys[idx]) if (graph_rule_keys[idx] == port_free(key)) return;
  graph_rule_keys.push_back(port_free(key));
  tcam_write(alloc_slot(), port_free(key), port_free_mask(), alloc_rule(), 100, forward_to(
             1 + graph_rule_keys.size()), 1'b0, 0, rec);
endtask

// rules for the keys of flows under each graph
task automatic graph_rules(input graph_flow_t flows[$], input graph_image graphs[$]);
  foreach (flows[idx]) begin
    foreach (graphs[graph]) graph_rule(graph_key(graphs[graph], flow_bytes(flows[idx], 0), 0));
  end
  u_host.wait_all(200000);
endtask

task automatic graph_send(input int unsigned port, input byte_q_t data, input int unsigned gap);
  inv_frame frame;
  frame = raw_frame(port, data);
  frame.gap = gap;
  graph_frames.push_back(frame);
  if (port == 0) u_rx0.send(frame);
  else u_rx1.send(frame);
endtask

task automatic graph_counters_snapshot();
  for (int port = 0; port < 2; port++) begin
    logic [31:0] counts[NUM_COUNTERS];
    u_host.read_counters(port, counts);
    foreach (counts[idx]) graph_counts[port][idx] = counts[idx];
  end
  u_tx0.frames.delete();
  u_tx1.frames.delete();
  u_exc.frames.delete();
  graph_frames.delete();
endtask

// Every frame sent since the snapshot against the graph active at its
// first beat: data unchanged, tdest and tuser of the rule of its key,
// latency PASS_LATENCY, and the port counters. Misses are expected only
// where allowed, and their records must carry the key.
task automatic graph_settle(input string what, input bit misses_allowed);
  inv_out_frame outs[2][$];
  int unsigned index[2];
  int unsigned hits[2];
  int unsigned misses[2];
  int unsigned records[2];
  inv_key_t miss_keys[2][$];
  drain();
  outs[0] = u_tx0.frames;
  outs[1] = u_tx1.frames;
  u_tx0.frames.delete();
  u_tx1.frames.delete();
  index  = '{0, 0};
  hits   = '{0, 0};
  misses = '{0, 0};
  foreach (graph_frames[idx]) begin
    inv_frame frame;
    graph_image graph;
    inv_key_t key;
    inv_rule rule;
    inv_out_frame out;
    int port;
    logic [QUEUE_W-1:0] queue;
    logic [TUSER_W-1:0] tuser;
    frame = graph_frames[idx];
    port  = frame.port;
    check(frame.sent, $sformatf("%s: frame %0d was never sent", what, frame.id));
    graph = graph_at(frame.first_cycle);
    key   = graph_key(graph, frame.data, port);
    rule  = model.lookup(key, model.version);
    if (rule == null) begin
      misses[port]++;
      miss_keys[port].push_back(key);
      check(misses_allowed, $sformatf(
            "%s: frame %0d port %0d at %0d misses under the %s graph",
            what,
            frame.id,
            port,
            frame.first_cycle,
            graph.name
            ));
      queue = port_cfg[port].miss_queue;
      tuser = '0;
    end else begin
      hits[port]++;
      queue = rule.action.queue;
      tuser = {1'b1, rule.rule_id};
    end
    if (index[port] >= outs[port].size()) begin
      fail($sformatf(
           "%s: frame %0d port %0d at %0d under the %s graph never left",
           what,
           frame.id,
           port,
           frame.first_cycle,
           graph.name
           ));
      continue;
    end
    out = outs[port][index[port]];
    index[port]++;
    checks++;
    if (first_difference(
            frame.data, out.data
        ) >= 0 || out.tdest != queue || out.tuser != tuser) begin
      fail($sformatf(
           {
             "%s: frame %0d port %0d len %0d at %0d under the %s graph: tdest %0d ",
             "tuser %h expected, seen len %0d tdest %0d tuser %h"
           },
           what,
           frame.id,
           port,
           frame.data.size(),
           frame.first_cycle,
           graph.name,
           queue,
           tuser,
           out.data.size(),
           out.tdest,
           out.tuser
           ));
    end
    if (frame.last_cycle - frame.first_cycle <= CUT_SPAN) begin
      check(out.first_cycle - frame.first_cycle == PASS_LATENCY, $sformatf(
            "%s: frame %0d port %0d latency %0d, PASS_LATENCY %0d",
            what,
            frame.id,
            port,
            out.first_cycle - frame.first_cycle,
            PASS_LATENCY
            ));
    end
  end
  for (int port = 0; port < 2; port++) begin
    while (index[port] < outs[port].size()) begin
      fail($sformatf(
           "%s: port %0d output of len %0d tuser %h at %0d matches no frame",
           what,
           port,
           outs[port][index[port]].data.size(),
           outs[port][index[port]].tuser,
           outs[port][index[port]].first_cycle
           ));
      index[port]++;
    end
  end

  // records of the misses, in frame order per port
  records = '{0, 0};
  foreach (u_exc.frames[idx]) begin
    inv_out_frame rec;
    inv_key_t seen;
    int port;
    rec  = u_exc.frames[idx];
    port = (rec.data.size() > HDR_PORT_BYTE) ? int'(rec.data[HDR_PORT_BYTE][1]) : 0;
    seen = '0;
    for (int byte_idx = 0; byte_idx < KEEP_W && byte_idx < rec.data.size(); byte_idx++) begin
      seen[8*byte_idx+:8] = rec.data[byte_idx];
    end
    if (records[port] < miss_keys[port].size()) begin
      check(seen == miss_keys[port][records[port]], $sformatf(
            "%s: record %0d of port %0d has key\n  %h\nthe model gives\n  %h",
            what,
            records[port],
            port,
            seen,
            miss_keys[port][records[port]]
            ));
    end
    records[port]++;
  end
  u_exc.frames.delete();

  // counters moved by exactly these frames
  for (int port = 0; port < 2; port++) begin
    logic [31:0] counts[NUM_COUNTERS];
    logic [31:0] moved [NUM_COUNTERS];
    u_host.read_counters(port, counts);
    foreach (counts[idx]) moved[idx] = counts[idx] - graph_counts[port][idx];
    check(
        moved[C_HITS] == hits[port] && moved[C_MISSES] == misses[port] &&
              moved[C_FRAMES_IN] == hits[port] + misses[port],
        $sformatf(
        "%s: port %0d counted %0d in, %0d hits, %0d misses; %0d hits and %0d misses expected",
        what,
        port,
        moved[C_FRAMES_IN],
        moved[C_HITS],
        moved[C_MISSES],
        hits[port],
        misses[port]
        ));
    for (int idx = C_RUNT; idx <= C_MISS_DROP; idx++) begin
      check(moved[idx] == 0, $sformatf(
            "%s: port %0d %s moved by %0d", what, port, counter_name(idx), moved[idx]));
    end
    check(records[port] == misses[port] && moved[C_EXC_SENT] == misses[port], $sformatf(
          "%s: port %0d sent %0d records (EXC_SENT %0d) for %0d misses",
          what,
          port,
          records[port],
          moved[C_EXC_SENT],
          misses[port]
          ));
    note($sformatf("%s: port %0d, %0d hits, %0d misses", what, port, hits[port], misses[port]));
    foreach (counts[idx]) graph_counts[port][idx] = counts[idx];
  end
  graph_frames.delete();
endtask

// =============================================================================
// Traffic
// =============================================================================
// The flows of the commit tests. Each parses differently under the reset
// graph and under the IPv6 and VXLAN graph, except the plain IPv4 ones.
function automatic void commit_flows(ref graph_flow_t flows[$]);
  graph_flow_t flow;
  flows.delete();
  flows.push_back(simple_flow(1, 4, PROTO_TCP));
  flows.push_back(simple_flow(2, 4, PROTO_UDP));
  flows.push_back(simple_flow(3, 6, PROTO_TCP));
  flow = simple_flow(4, 6, PROTO_UDP);
  flow.outer.ext = '{NH_HBH};
  flow.outer.tags = 1;
  flows.push_back(flow);
  flows.push_back(tunnel_flow(5, TUNNEL_VXLAN, 4, 4, PROTO_TCP));
  flow = tunnel_flow(6, TUNNEL_VXLAN, 6, 6, PROTO_UDP);
  flow.outer.tags = 1;
  flow.inner.tags = 1;
  flow.inner.ext = '{NH_DEST};
  flows.push_back(flow);
  flows.push_back(tunnel_flow(7, TUNNEL_VXLAN, 4, 6, NH_ICMP6));
  flow = simple_flow(8, 6, NH_ICMP6);
  flow.outer.tags = 2;
  flow.outer.tpid = '{16'h88A8, TPID_CTAG};
  flows.push_back(flow);
endfunction

// Frames of the flows at line rate on a port, with random lengths from the
// shortest the flow allows up to 300 bytes.
task automatic graph_traffic(input int unsigned port, input graph_flow_t flows[$],
                             input int unsigned count);
  for (int idx = 0; idx < int'(count); idx++) begin
    graph_flow_t flow;
    int unsigned length;
    flow   = flows[rng.below(flows.size())];
    length = rng.chance(50) ? 0 : rng.range(60, 300);
    graph_send(port, flow_bytes(flow, length), 0);
  end
endtask

task automatic graph_start(input bit graph_irq);
  start_up();
  graph_history_reset(0);
  u_host.reg_write(REG_IRQ_ENABLE, graph_irq ? (32'h1 << IRQ_GRAPH) : 32'h0);
  graph_rule_keys.delete();
endtask

// some old-graph frames must differ from their new-graph keys, or the test
// could not tell the graphs apart
function automatic void graph_flows_differ(graph_flow_t flows[$], graph_image one,
                                           graph_image other);
  int unsigned differ;
  differ = 0;
  foreach (flows[idx]) begin
    byte_q_t data;
    data = flow_bytes(flows[idx], 0);
    if (graph_key(one, data, 0) != graph_key(other, data, 0)) differ++;
  end
  check(differ >= flows.size() / 2, $sformatf(
        "only %0d of %0d flows parse differently under the %s and %s graphs",
        differ,
        flows.size(),
        one.name,
        other.name
        ));
endfunction

// =============================================================================
// graph_regs
// =============================================================================
function automatic void graph_tables_agree(graph_image image, inv_graph graph);
  int unsigned differ;
  differ = 0;
  for (int offset = REG_TPID0; offset < 12'hC00; offset += 4) begin
    bit mapped;
    logic [31:0] value;
    if (!graph_image::holds_graph(ADDR_W'(offset))) continue;
    value = graph_reg_value(graph, 12'(offset), mapped);
    if (value != image.word(ADDR_W'(offset))) begin
      differ++;
      if (differ <= 4) begin
        fail($sformatf(
             "%s graph at %h: %h here, %h in the model",
             image.name,
             offset,
             image.word(
                 ADDR_W'(offset)
             ),
             value
             ));
      end
    end
  end
  check(differ == 0, $sformatf("%s graph: %0d registers differ from the model's", image.name, differ
        ));
endfunction

// Reset values of the graph window, read back of every graph register with
// reserved bits set, state 0 read-only, SLVERR on the unmapped offsets of
// the window, GRAPH_CTRL and GRAPH_STATUS, and the graph interrupt cause.
task automatic test_graph_regs();
  graph_image expected;
  logic [31:0] data;
  logic [1:0] resp;
  longint accepted;
  longint response;
  int unsigned unmapped;
  graph_start(1'b0);

  // the graphs of the specification as the map test and the model have them
  graph_tables_agree(reset_image(), reset_graph());
  graph_tables_agree(vxlan_image(), ipv6_vxlan_graph());
  expected = reset_image();
  for (int offset = REG_GRAPH_CTRL; offset < 12'hC00; offset += 4) begin
    if (!u_host.mapped(ADDR_W'(offset), 2)) continue;
    check(expected.word(ADDR_W'(offset)) == u_host.graph_reset_value(ADDR_W'(offset)), $sformatf(
          "reset graph tables disagree at %h: %h and %h",
          offset,
          expected.word(
              ADDR_W'(offset)
          ),
          u_host.graph_reset_value(
              ADDR_W'(offset)
          )
          ));
  end
  graph_compare(expected, "after reset");
  reg_check(REG_GRAPH_STATUS, 32'h0, "GRAPH_STATUS after reset");
  reg_check(REG_GRAPH_CTRL, 32'h0, "GRAPH_CTRL after reset");

  // unmapped offsets of the window, read and written
  unmapped = 0;
  for (int offset = REG_GRAPH_CTRL; offset < 12'hC00; offset += 4) begin
    if (u_host.mapped(ADDR_W'(offset), 2)) continue;
    unmapped++;
    u_host.u_master.read_resp(ADDR_W'(offset), data, resp);
    check(resp == RESP_SLVERR && data == 0, $sformatf(
          "read of unmapped %h: %h with response %0d", offset, data, resp));
    u_host.u_master.write_resp(ADDR_W'(offset), rng.next(), resp);
    check(resp == RESP_SLVERR, $sformatf("write to unmapped %h: response %0d", offset, resp));
  end
  check(unmapped == 2 + (12'h400 - 12'h2A0) / 4 + (12'h800 - 12'h500) / 4, $sformatf(
        "%0d unmapped offsets in the graph window", unmapped));
  graph_compare(expected, "after the unmapped writes");

  // state 0 is read-only
  u_host.reg_write(REG_STATE0_A, 32'hFFFF_FFFF);
  u_host.reg_write(REG_STATE0_A + STATE_B, 32'hFFFF_FFFF);
  reg_check(REG_STATE0_A, 32'h7, "STATE0_A after a write of ones");
  reg_check(REG_STATE0_A + STATE_B, 32'h0, "STATE0_B after a write of ones");

  // every graph register with random values, reserved bits included
  for (int offset = REG_TPID0; offset < 12'hC00; offset += 4) begin
    logic [ADDR_W-1:0] addr;
    logic [31:0] pattern;
    addr = ADDR_W'(offset);
    if (!graph_image::holds_graph(addr)) continue;
    pattern = rng.next();
    u_host.reg_write(addr, pattern);
    expected.take_word(addr, pattern);
    u_host.reg_read(addr, data);
    check(data == expected.word(addr), $sformatf(
          "%s after a write of %h: %h, %h expected",
          u_host.reg_name(
              addr, 2
          ),
          pattern,
          data,
          expected.word(
              addr
          )
          ));
  end
  graph_compare(expected, "after the random writes");
  reg_check(REG_GRAPH_STATUS, 32'h0, "GRAPH_STATUS after the shadow writes");

  // GRAPH_CTRL 0 and GRAPH_STATUS writes leave the commit state
  u_host.reg_write(REG_GRAPH_CTRL, 32'hFFFF_FFFE);
  repeat (20) @(posedge clk);
  reg_check(REG_GRAPH_STATUS, 32'h0, "GRAPH_STATUS after a write of 0 to commit");
  u_host.reg_write(REG_GRAPH_STATUS, 32'hFFFF_FFFF);
  reg_check(REG_GRAPH_STATUS, 32'h0, "GRAPH_STATUS after a write of ones");

  // the IPv6 and VXLAN graph over the random one, committed with the ports
  // idle; the graph cause is set with its enable off, so irq_o stays low
  shadow_graph = expected;
  graph_load(vxlan_image());
  graph_compare(vxlan_image(), "IPv6 and VXLAN graph written");
  u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1, resp, accepted, response);
  check(resp == RESP_OK, $sformatf("commit answered %0d", resp));
  repeat (COMMIT_BOUND + 1) @(posedge clk);
  u_host.reg_read(REG_GRAPH_STATUS, data);
  check((data & GRAPH_STATUS_FIELDS) == 32'h2 && (data & ~32'h13) == 0, $sformatf(
        "GRAPH_STATUS %h after a commit with the ports idle", data));
  reg_check(REG_IRQ_STATUS, 32'h1 << IRQ_GRAPH, "IRQ_STATUS with the commit done");
  check(!irq, "irq_o high with the graph cause disabled");
  graph_compare(vxlan_image(), "IPv6 and VXLAN graph committed");

  // enable, then clear by a write of 1 to done
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_GRAPH);
  repeat (IRQ_DELAY) @(posedge clk);
  check(irq, "irq_o low with the graph cause set and enabled");
  u_host.reg_write(REG_GRAPH_STATUS, 32'h1);
  reg_check(REG_GRAPH_STATUS, data & 32'h13, "GRAPH_STATUS after a write of 1 to pending");
  u_host.reg_write(REG_GRAPH_STATUS, 32'h2);
  repeat (IRQ_DELAY) @(posedge clk);
  check(!irq, "irq_o high after done was cleared");
  u_host.reg_read(REG_GRAPH_STATUS, data);
  check((data & GRAPH_STATUS_FIELDS) == 0, $sformatf("GRAPH_STATUS %h after the clear", data));
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with done cleared");

  // a second commit of the same graph sets done again, and the enable
  // off drops irq_o with the cause still set
  u_host.reg_write(REG_GRAPH_CTRL, 32'h1);
  repeat (COMMIT_BOUND + 1) @(posedge clk);
  reg_check(REG_IRQ_STATUS, 32'h1 << IRQ_GRAPH, "IRQ_STATUS after the second commit");
  check(irq, "irq_o low after the second commit");
  u_host.reg_write(REG_IRQ_ENABLE, 32'h0);
  repeat (IRQ_DELAY) @(posedge clk);
  check(!irq, "irq_o high with the graph cause disabled again");
  u_host.reg_write(REG_GRAPH_STATUS, 32'h2);
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the second clear");
  graph_compare(vxlan_image(), "after the second commit");
endtask

// =============================================================================
// commit_traffic
// =============================================================================
// Commits of the IPv6 and VXLAN graph and back to the reset graph under
// line-rate traffic on both ports. Every frame must get the key of the graph
// active at its first beat, and every commit completes within its bound.
task automatic commit_rounds(input string what, input int unsigned rounds, input bit port0_busy,
                             input bit port1_busy, input graph_flow_t flows[$]);
  for (int round = 0; round < int'(rounds); round++) begin
    graph_image target;
    longint response;
    target = (round % 2 == 0) ? vxlan_image() : reset_image();
    graph_load(target);
    if (port0_busy) graph_traffic(0, flows, 150);
    if (port1_busy) graph_traffic(1, flows, 150);
    repeat (rng.range(20, 120)) @(posedge clk);
    graph_commit($sformatf("%s, commit %0d of the %s graph", what, round, target.name), response);
    graph_compare(target, $sformatf("%s, after commit %0d", what, round));
    wait_sources();
  end
endtask

task automatic test_commit_traffic();
  graph_flow_t flows [$];
  graph_image  graphs[$];
  graph_start(1'b1);
  commit_flows(flows);
  graphs = '{reset_image(), vxlan_image()};
  graph_flows_differ(flows, graphs[0], graphs[1]);
  graph_rules(flows, graphs);
  graph_counters_snapshot();
  commit_rounds("both ports busy", 4, 1'b1, 1'b1, flows);
  graph_settle("commits under traffic", 1'b0);
endtask

// =============================================================================
// commit_idle
// =============================================================================
// One port idle through each commit. The commit still completes within its
// bound, and the idle port's next frame is parsed by the new graph.
task automatic test_commit_idle();
  graph_flow_t flows [$];
  graph_image  graphs[$];
  graph_start(1'b1);
  commit_flows(flows);
  graphs = '{reset_image(), vxlan_image()};
  graph_rules(flows, graphs);
  graph_counters_snapshot();
  commit_rounds("port 1 idle", 2, 1'b1, 1'b0, flows);
  commit_rounds("port 0 idle", 2, 1'b0, 1'b1, flows);
  commit_rounds("both ports idle", 2, 1'b0, 1'b0, flows);

  // the first frame of the idle port after a commit, then traffic on both
  graph_load(vxlan_image());
  begin
    longint response;
    graph_commit("commit before the first frame of port 1", response);
  end
  foreach (flows[idx]) graph_send(1, flow_bytes(flows[idx], 0), 0);
  graph_traffic(0, flows, 40);
  wait_sources();
  graph_settle("commits with a port idle", 1'b0);
endtask

// =============================================================================
// commit_pending_write
// =============================================================================
// Shadow writes and a second commit while a commit is pending are refused
// with SLVERR and change nothing. The pending window is found from the
// completion of each commit (irq_o), so a write answered before it must be
// refused, one accepted after it must be taken, and one in between is
// checked against what its response says.
task automatic pending_attempt(input string what, input graph_image target,
                               input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                               output bit refused);
  logic [1:0] resp;
  logic [1:0] write_resp;
  longint accepted;
  longint response;
  longint write_accepted;
  longint write_done;
  longint done_at;
  int unsigned rises;
  logic [31:0] value;
  logic [ADDR_W-1:0] differ_addr;
  inv_bus_req pending_read;
  refused = 1'b0;
  rises   = irq_rises.size();
  u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1, resp, accepted, response);
  check(resp == RESP_OK, $sformatf("%s: commit answered %0d", what, resp));
  commit_graph.push_back(shadow_graph.copy(shadow_graph.name));
  commit_cycle.push_back(response);

  // A read in the pending window returns the committed graph. Entry 4
  // differs between the two graphs that the rounds commit.
  differ_addr = REG_TRANS0_VALUE + ADDR_W'(TRANS_STRIDE * 4);
  graph_forked_done = 1'b0;
  fork
    begin
      u_host.u_master.read_from(differ_addr, response + 1, graph_forked_read);
      graph_forked_done = 1'b1;
    end
  join_none
  u_host.u_master.write_timed(addr, data, write_resp, write_accepted, write_done);
  wait (graph_forked_done);
  pending_read = graph_forked_read;
  check(pending_read.data == target.word(differ_addr) && pending_read.resp == RESP_OK, $sformatf(
        "%s: TRANS4_VALUE read %0d cycles after the commit: %h with response %0d, %h committed",
        what,
        pending_read.done - response,
        pending_read.data,
        pending_read.resp,
        target.word(
            differ_addr
        )
        ));
  while (cycle < response + COMMIT_BOUND + IRQ_DELAY + 2) @(posedge clk);
  check(irq_rises.size() == rises + 1, $sformatf(
        "%s: irq_o rose %0d times for one commit", what, irq_rises.size() - rises));
  done_at = (irq_rises.size() > rises) ? irq_rises[rises] : response + COMMIT_BOUND;
  check(done_at <= response + COMMIT_BOUND + IRQ_DELAY, $sformatf(
        "%s: irq_o rose %0d cycles after bvalid", what, done_at - response));
  if (write_done + IRQ_DELAY < done_at) begin
    check(write_resp == RESP_SLVERR, $sformatf(
          "%s: write to %s answered %0d at %0d, commit pending until %0d",
          what,
          u_host.reg_name(
              addr, 2
          ),
          write_resp,
          write_done,
          done_at
          ));
  end
  if (write_accepted > done_at) begin
    check(
        write_resp == RESP_OK, $sformatf(
        "%s: write to %s after completion answered %0d", what, u_host.reg_name(addr, 2), write_resp
        ));
  end
  if (write_resp == RESP_SLVERR) refused = 1'b1;
  else if (write_resp == RESP_OK) shadow_graph.take_word(addr, data);
  else fail($sformatf("%s: write answered %0d", what, write_resp));
  u_host.reg_read(addr, value);
  check(value == shadow_graph.word(addr), $sformatf(
        "%s: %s reads %h after a write answered %0d, %h expected",
        what,
        u_host.reg_name(
            addr, 2
        ),
        value,
        write_resp,
        shadow_graph.word(
            addr
        )
        ));
  u_host.reg_write(REG_GRAPH_STATUS, 32'h2);
endtask

task automatic test_commit_pending_write();
  graph_flow_t flows[$];
  graph_image graphs[$];
  graph_image tpid_graph;
  int unsigned refused[3];
  logic [ADDR_W-1:0] targets[3];
  int unsigned second_refused;
  bit was_refused;
  graph_start(1'b1);
  commit_flows(flows);
  tpid_graph = vxlan_image();
  tpid_graph.name = "IPv6 and VXLAN with TPID2";
  tpid_graph.set_tpid(2, TPID_THIRD, 1'b1);
  graphs = '{reset_image(), vxlan_image(), tpid_graph};
  begin
    graph_flow_t flow;
    flow = simple_flow(20, 4, PROTO_TCP);
    flow.outer.tags = 1;
    flow.outer.tpid = '{TPID_THIRD, TPID_CTAG};
    flows.push_back(flow);
  end
  graph_rules(flows, graphs);
  graph_counters_snapshot();

  // TPID, state and transition writes in the pending window; each would
  // change the parse of frames still in flight under the old graph
  targets = '{
      REG_TPID0 + 12'h8,
      REG_STATE0_A + ADDR_W'(STATE_STRIDE * 3) + STATE_B,
      REG_TRANS0_VALUE + ADDR_W'(TRANS_STRIDE * 1) + TRANS_ACTION
  };
  refused = '{0, 0, 0};
  second_refused = 0;
  for (int round = 0; round < 12; round++) begin
    graph_image target;
    int pick;
    target = (round % 2 == 0) ? vxlan_image() : reset_image();
    pick   = round % 3;
    graph_load(target);
    graph_traffic(0, flows, 60);
    graph_traffic(1, flows, 60);
    repeat (rng.range(30, 80)) @(posedge clk);
    pending_attempt($sformatf("round %0d", round), target, targets[pick], rng.next(), was_refused);
    if (was_refused) refused[pick]++;

    // the refused write, if any, left the committed graph
    graph_load(target);
    wait_sources();
  end

  // a second commit in the pending window
  for (int round = 0; round < 6; round++) begin
    graph_image target;
    logic [1:0] resp;
    logic [1:0] second_resp;
    longint accepted;
    longint response;
    longint second_accepted;
    longint second_done;
    int unsigned rises;
    target = (round % 2 == 0) ? vxlan_image() : reset_image();
    graph_load(target);
    graph_traffic(0, flows, 60);
    graph_traffic(1, flows, 60);
    repeat (rng.range(30, 80)) @(posedge clk);
    rises = irq_rises.size();
    u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1, resp, accepted, response);
    check(resp == RESP_OK, $sformatf("second commit round %0d: commit answered %0d", round, resp));
    commit_graph.push_back(shadow_graph.copy(shadow_graph.name));
    commit_cycle.push_back(response);
    u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1, second_resp, second_accepted, second_done);
    while (cycle < second_done + COMMIT_BOUND + IRQ_DELAY + 2) @(posedge clk);
    if (second_resp == RESP_SLVERR) begin
      second_refused++;
      check(irq_rises.size() == rises + 1, $sformatf(
            "second commit round %0d: irq_o rose %0d times for one commit",
            round,
            irq_rises.size() - rises
            ));
    end else begin
      // taken after completion, so it commits the same graph again
      check(irq_rises.size() >= rises + 1 && second_accepted > irq_rises[rises], $sformatf(
            "second commit round %0d answered %0d while pending", round, second_resp));
      commit_graph.push_back(shadow_graph.copy(shadow_graph.name));
      commit_cycle.push_back(second_done);
    end
    u_host.reg_write(REG_GRAPH_STATUS, 32'h2);
    graph_compare(target, $sformatf("second commit round %0d", round));
    wait_sources();
  end
  foreach (refused[pick]) begin
    check(refused[pick] != 0, $sformatf(
          "no write to %s fell in a pending commit", u_host.reg_name(targets[pick], 2)));
  end
  check(second_refused != 0, "no second commit fell in a pending commit");

  // a write after completion is taken and commits: TPID2 0x9100
  graph_load(tpid_graph);
  reg_check(REG_TPID0 + 12'h8, {15'h0, 1'b1, TPID_THIRD}, "TPID2 written after completion");
  begin
    longint response;
    graph_commit("commit of TPID2", response);
  end
  graph_traffic(0, flows, 60);
  graph_traffic(1, flows, 60);
  wait_sources();
  graph_settle("writes in the pending window", 1'b0);
endtask

// =============================================================================
// commit_reset
// =============================================================================
// Reset in the middle of a pending commit under traffic, with a graph write
// and a read of GRAPH_STATUS offered in the first cycle after reset. Both
// copies return to the reset graph, GRAPH_STATUS to 0, and frames after the
// reset get the keys of the reset graph.
task automatic test_commit_reset();
  graph_flow_t flows[$];
  graph_image graphs[$];
  graph_image written;
  inv_bus_req first_write;
  inv_bus_req first_read;
  logic [1:0] resp;
  logic [31:0] value;
  longint accepted;
  longint response;
  graph_start(1'b1);
  commit_flows(flows);
  // after reset only the reset graph's keys have rules, so a frame parsed
  // by any other graph misses
  graphs = '{reset_image()};

  // reset the cycle after bvalid of a commit, frames on both ports
  graph_load(vxlan_image());
  u_host.poll_enable = 1'b0;
  while (!u_host.u_master.idle()) @(posedge clk);
  graph_traffic(0, flows, 200);
  graph_traffic(1, flows, 200);
  repeat (50) @(posedge clk);
  u_host.u_master.write_timed(REG_GRAPH_CTRL, 32'h1, resp, accepted, response);
  check(resp == RESP_OK, $sformatf("commit answered %0d", resp));
  check(!u_rx0.idle() && !u_rx1.idle(), "traffic ended before the reset");
  rst_n <= 1'b0;
  u_rx0.flush();
  u_rx1.flush();
  repeat (5) @(posedge clk);
  wait_sources();
  scoreboard_reset();
  graph_frames.delete();

  // a graph write and a GRAPH_STATUS read offered in the first cycle after
  // reset, each waiting for its ready
  release_frames[0] = null;
  release_frames[1] = null;
  release_request   = 1'b1;
  wait (release_pending);
  graph_forked_done = 1'b0;
  fork
    begin
      u_host.u_master.read_from(REG_GRAPH_STATUS, release_cycle, graph_forked_read);
      graph_forked_done = 1'b1;
    end
  join_none
  u_host.u_master.write_from(REG_TPID0 + 12'hC, 32'h0001_9100, release_cycle, first_write);
  wait (graph_forked_done);
  first_read = graph_forked_read;
  check(reset_rise_cycle == release_cycle, $sformatf(
        "reset rose at %0d, planned %0d", reset_rise_cycle, release_cycle));
  check(first_write.offered == release_cycle && first_write.resp == RESP_OK, $sformatf(
        "TPID3 write offered at %0d, answered %0d, reset rose at %0d",
        first_write.offered,
        first_write.resp,
        reset_rise_cycle
        ));
  check(
      first_read.offered == release_cycle && first_read.resp == RESP_OK && first_read.data == 32'h0,
      $sformatf(
      "GRAPH_STATUS read offered at %0d: %h with response %0d",
      first_read.offered,
      first_read.data,
      first_read.resp
      ));

  // both copies at the reset graph but TPID3 in the shadow
  graph_history_reset(reset_rise_cycle);
  written = reset_image();
  written.name = "reset with TPID3";
  written.take_word(REG_TPID0 + 12'hC, 32'h0001_9100);
  graph_compare(written, "after reset");
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  shadow_graph = written;

  // frames after reset under the reset graph, the TPID3 write not committed
  resync_ports();
  wait_ready();
  u_host.poll_enable = 1'b1;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_GRAPH);
  graph_rule_keys.delete();
  graph_rules(flows, graphs);
  graph_counters_snapshot();
  graph_traffic(0, flows, 100);
  graph_traffic(1, flows, 100);
  wait_sources();
  graph_settle("after a reset in a pending commit", 1'b0);

  // a reset in mid-traffic with a committed graph, then the reset graph
  graph_load(vxlan_image());
  graph_commit("commit before the second reset", response);
  u_host.poll_enable = 1'b0;
  while (!u_host.u_master.idle()) @(posedge clk);
  graph_traffic(0, flows, 100);
  graph_traffic(1, flows, 100);
  repeat (100) @(posedge clk);
  apply_reset(8);
  u_rx0.flush();
  u_rx1.flush();
  wait_sources();
  scoreboard_reset();
  graph_frames.delete();
  graph_history_reset(reset_rise_cycle);
  graph_compare(reset_image(), "after a reset in mid-traffic");
  reg_check(REG_GRAPH_STATUS, 32'h0, "GRAPH_STATUS after a reset in mid-traffic");
  resync_ports();
  wait_ready();
  u_host.poll_enable = 1'b1;
  u_host.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_GRAPH);
  graph_rule_keys.delete();
  graph_rules(flows, graphs);
  graph_counters_snapshot();
  graph_traffic(0, flows, 100);
  graph_traffic(1, flows, 100);
  wait_sources();
  graph_settle("after a reset in mid-traffic", 1'b0);
endtask

// =============================================================================
// custom_geneve
// =============================================================================
// A GENEVE graph committed, then tunneled frames with GENEVE options, tags
// of TPID 0x9100 on the outer and inner Ethernet headers and IPv6
// extension headers on both sides of the tunnel. No rule matches, so every
// frame sends its key in an exception record, spaced so that each record
// has a token.
task automatic test_custom_geneve();
  graph_flow_t flows[$];
  graph_image geneve;
  longint response;
  graph_start(1'b1);
  set_tokens(0, 8, 8);
  set_tokens(1, 8, 8);
  geneve = geneve_image();
  graph_load(geneve);
  graph_commit("commit of the GENEVE graph", response);
  graph_compare(geneve, "GENEVE graph committed");
  graph_counters_snapshot();

  for (int idx = 0; idx < 6; idx++) begin
    graph_flow_t flow;
    flow = tunnel_flow(
        40 + idx,
        TUNNEL_GENEVE,
        (idx % 2 == 0) ? 6 : 4,
        (idx < 3) ? 4 : 6,
        (idx % 3 == 0) ? PROTO_TCP : PROTO_UDP
    );
    flow.geneve_words = (idx == 0) ? 0 : (idx == 1) ? 2 : (idx == 2) ? 5 : 1 + idx;
    flow.outer.tags = 1 + idx % 2;
    flow.outer.tpid = '{TPID_THIRD, (idx % 4 == 1) ? TPID_THIRD : TPID_CTAG};
    flow.inner.tags = (idx == 5) ? 0 : 1;
    flow.inner.tpid = '{TPID_THIRD, TPID_CTAG};
    if (flow.outer.ip == 6) flow.outer.ext = '{NH_HBH};
    if (flow.inner.ip == 6) flow.inner.ext = '{NH_DEST};
    flows.push_back(flow);
  end
  // VXLAN in the same graph, and a frame with a 0x9100 tag and no tunnel
  begin
    graph_flow_t flow;
    flow = tunnel_flow(50, TUNNEL_VXLAN, 4, 4, PROTO_UDP);
    flow.inner.tags = 1;
    flow.inner.tpid = '{TPID_THIRD, TPID_CTAG};
    flows.push_back(flow);
    flow = simple_flow(51, 6, PROTO_TCP);
    flow.outer.tags = 2;
    flow.outer.tpid = '{TPID_THIRD, TPID_THIRD};
    flows.push_back(flow);
  end

  // what the keys must show, so the test covers what it claims
  foreach (flows[idx]) begin
    inv_key_t key;
    key = graph_key(geneve, flow_bytes(flows[idx], 0), 0);
    if (flows[idx].tunnel != TUNNEL_NONE) begin
      check(
          key.flags.tunnel && key.tun_vni == flows[idx].vni && !key.flags.parse_incomplete &&
                !key.flags.header_malformed && key.l4_dst == flows[idx].inner.l4_dst,
          $sformatf(
          "flow %0d: the model gives tunnel %b vni %h, incomplete %b, l4_dst %0d",
          idx,
          key.flags.tunnel,
          key.tun_vni,
          key.flags.parse_incomplete,
          key.l4_dst
          ));
    end
  end

  for (int round = 0; round < 2; round++) begin
    foreach (flows[idx]) begin
      graph_send(idx % 2, flow_bytes(flows[idx], (round == 0) ? 0 : 200), 40);
    end
  end
  wait_sources();
  graph_settle("GENEVE graph", 1'b1);
endtask

// =============================================================================
// graph_user_flags
// =============================================================================
// Transitions with user flags, one with the malformed marker and two with
// last, on frames that take each of them; the keys come back in exception
// records and must equal the model's.
task automatic test_graph_user_flags();
  graph_flow_t flows[$];
  graph_image graph;
  longint response;
  int unsigned seen_user;
  int unsigned seen_malformed;
  graph_start(1'b1);
  set_tokens(0, 8, 8);
  set_tokens(1, 8, 8);
  graph = user_flags_image();
  graph_load(graph);
  graph_commit("commit of the user flags graph", response);
  graph_counters_snapshot();

  flows.push_back(simple_flow(60, 4, PROTO_TCP));
  begin
    graph_flow_t flow;
    flow = simple_flow(61, 4, PROTO_TCP);
    flow.outer.l4_dst = 16'd443;
    flow.outer.tags = 1;
    flows.push_back(flow);
    flows.push_back(simple_flow(62, 4, PROTO_UDP));
    flows.push_back(simple_flow(63, 4, PROTO_GRE));
    flows.push_back(simple_flow(64, 4, PROTO_ICMP));
    flows.push_back(simple_flow(65, 6, PROTO_TCP));
    flow = simple_flow(66, 4, PROTO_GRE);
    flow.outer.tags = 2;
    flow.outer.ip_options = 8;
    flows.push_back(flow);
  end
  seen_user = 0;
  seen_malformed = 0;
  foreach (flows[idx]) begin
    inv_key_t key;
    key = graph_key(graph, flow_bytes(flows[idx], 0), 0);
    if (key.flags.user == (USER_L2 | USER_TCP | USER_HTTPS)) seen_user++;
    if (key.flags.header_malformed && key.flags.user == (USER_L2 | USER_GRE)) seen_malformed++;
  end
  check(seen_user == 1 && seen_malformed == 2, $sformatf(
        "the model gives %0d keys with every user flag and %0d malformed GRE keys",
        seen_user,
        seen_malformed
        ));

  for (int round = 0; round < 2; round++) begin
    foreach (flows[idx]) graph_send((idx + round) % 2, flow_bytes(flows[idx], 70 * round), 40);
  end
  wait_sources();
  graph_settle("user flags graph", 1'b1);

  // back to the reset graph: the same frames carry no user flag
  graph_load(reset_image());
  graph_commit("commit of the reset graph", response);
  foreach (flows[idx]) graph_send(idx % 2, flow_bytes(flows[idx], 0), 40);
  wait_sources();
  graph_settle("reset graph after the user flags graph", 1'b1);
endtask

// =============================================================================
// graph_no_ip
// =============================================================================
// The IPv6 and VXLAN graph with two more Ethernet entries that go straight
// to the TCP state (EtherType 0x88B5) and to the ICMP state (0x88B6), so a
// ports or ICMP-like header is recorded without an IP header, also inside a
// VXLAN tunnel whose outer IP header is not in the key. The L4 fields of
// such a key are 0. The frames first miss, so their records carry the key,
// and then hit ternary rules on the same keys.
localparam logic [15:0] ETYPE_RAW_TCP = 16'h88B5;
localparam logic [15:0] ETYPE_RAW_ICMP = 16'h88B6;

function automatic graph_image no_ip_image();
  graph_image graph;
  graph = vxlan_image();
  graph.name = "L4 without IP";
  graph.set_trans(31, 0, 5'h1F, {ETYPE_RAW_TCP, 16'h0}, 32'hFFFF_0000, 2);
  graph.set_trans(32, 0, 5'h1F, {ETYPE_RAW_ICMP, 16'h0}, 32'hFFFF_0000, 4);
  return graph;
endfunction

task automatic test_graph_no_ip();
  graph_flow_t flows[$];
  graph_image graph;
  graph_image graphs[$];
  longint response;
  int unsigned bare;
  graph_start(1'b1);
  set_tokens(0, 8, 8);
  set_tokens(1, 8, 8);
  graph = no_ip_image();
  graph_load(graph);
  graph_commit("commit of the graph with L4 headers without IP", response);
  graph_counters_snapshot();

  // L4 headers without IP, plain, tagged and tunneled, and one IPv4 flow
  begin
    graph_flow_t flow;
    flows.push_back(simple_flow(80, 0, PROTO_TCP));
    flow = simple_flow(81, 0, PROTO_ICMP);
    flow.outer.ether_type = ETYPE_RAW_ICMP;
    flows.push_back(flow);
    flow = simple_flow(82, 0, PROTO_TCP);
    flow.outer.tags = 2;
    flow.outer.tpid = '{16'h88A8, TPID_CTAG};
    flows.push_back(flow);
    flows.push_back(tunnel_flow(83, TUNNEL_VXLAN, 4, 0, PROTO_TCP));
    flow = tunnel_flow(84, TUNNEL_VXLAN, 6, 0, PROTO_ICMP);
    flow.inner.ether_type = ETYPE_RAW_ICMP;
    flow.inner.tags = 1;
    flows.push_back(flow);
    flows.push_back(simple_flow(85, 4, PROTO_TCP));
  end

  // what the keys must show, so the test covers what it claims
  bare = 0;
  foreach (flows[idx]) begin
    inv_key_t key;
    graph_layer_t layer;
    layer = (flows[idx].tunnel != TUNNEL_NONE) ? flows[idx].inner : flows[idx].outer;
    key = graph_key(graph, flow_bytes(flows[idx], 0), 0);
    check(!key.flags.parse_incomplete && !key.flags.header_malformed &&
              key.flags.tunnel == (flows[idx].tunnel != TUNNEL_NONE) && layer.l4_src != 0 &&
              layer.l4_dst != 0, $sformatf(
          "flow %0d: the model gives incomplete %b, malformed %b, tunnel %b", idx,
          key.flags.parse_incomplete, key.flags.header_malformed, key.flags.tunnel));
    if (layer.ip == 0) begin
      check(key.eth_type == layer.ether_type && key.ip_proto == 0 && key.l4_src == 0 &&
                key.l4_dst == 0, $sformatf(
            "flow %0d without IP: the model gives eth_type %h, ip_proto %0d, l4 %0d %0d", idx,
            key.eth_type, key.ip_proto, key.l4_src, key.l4_dst));
      bare++;
    end else begin
      check(key.l4_src == layer.l4_src && key.l4_dst == layer.l4_dst, $sformatf(
            "flow %0d over IPv4: the model gives l4 %0d %0d", idx, key.l4_src, key.l4_dst));
    end
  end
  check(bare == 5, $sformatf("%0d flows without an IP header, 5 expected", bare));

  // misses, then hits on rules for the same keys
  for (int round = 0; round < 2; round++) begin
    foreach (flows[idx]) graph_send((idx + round) % 2, flow_bytes(flows[idx], 90 * round), 40);
  end
  wait_sources();
  graph_settle("L4 headers without IP, no rules", 1'b1);
  graphs.push_back(graph);
  graph_rules(flows, graphs);
  for (int round = 0; round < 2; round++) begin
    foreach (flows[idx]) graph_send((idx + round) % 2, flow_bytes(flows[idx], 90 * round), 40);
  end
  wait_sources();
  graph_settle("L4 headers without IP, rules on their keys", 1'b0);
endtask

// =============================================================================
// Dispatch
// =============================================================================
`TB_TEST(graph_regs)
`TB_TEST(commit_traffic)
`TB_TEST(commit_idle)
`TB_TEST(commit_pending_write)
`TB_TEST(commit_reset)
`TB_TEST(custom_geneve)
`TB_TEST(graph_user_flags)
`TB_TEST(graph_no_ip)
