// =============================================================================
// tb_ingress.sv : ingress capture, parser and drop testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_ingress;

  import inv_pkg::*;
  import inv_tb_pkg::*;

  localparam logic [SRC_W-1:0] PORT = 1'b1;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned DRAIN_CYCLES = 24;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  // frame limits of the specification, not of the RTL package
  localparam int unsigned FRAME_MIN_BYTES = 60;
  localparam int unsigned FRAME_MAX_BYTES = 9216;
  localparam int unsigned LEN_LIMIT = FRAME_MAX_BYTES + BEAT_BYTES;

  // Every key leaves exactly INGRESS_KEY_LAT cycles after its frame's first
  // beat, as the specification's parse stages and extraction give it.
  localparam int unsigned KEY_LAT = 12;
  localparam real WIRE_CYCLES_PER_BYTE = 0.036;

  initial begin
    if (INGRESS_KEY_LAT != KEY_LAT) begin
      $display("TEST FAILED");
      $fatal(1, "INGRESS_KEY_LAT %0d, the specification gives %0d", INGRESS_KEY_LAT, KEY_LAT);
    end
  end

  typedef logic [7:0] frame_t[$];

  // ===========================================================================
  // Clock and design under test
  // ===========================================================================
  logic clk;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic rx_valid = 1'b0;
  logic [BEAT_W-1:0] rx_data;
  logic [KEEP_W-1:0] rx_keep;
  logic rx_last;
  logic rx_user;
  logic beat_valid;
  inv_beat_t beat;
  logic key_valid;
  inv_key_req_t key;
  inv_port_cnt_t cnt;
  inv_parse_pkg::inv_parse_graph_t [inv_parse_pkg::GRAPH_COPIES-1:0] graph;
  logic graph_copy = 1'b0;
  logic [inv_parse_pkg::GRAPH_COPIES-1:0] graph_busy;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  inv_ingress #(
      .PORT(PORT)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .s_axis_tvalid_i(rx_valid),
      .s_axis_tdata_i (rx_data),
      .s_axis_tkeep_i (rx_keep),
      .s_axis_tlast_i (rx_last),
      .s_axis_tuser_i (rx_user),
      .graph_i        (graph),
      .graph_copy_i   (graph_copy),
      .graph_busy_o   (graph_busy),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .key_valid_o    (key_valid),
      .key_o          (key),
      .cnt_o          (cnt)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= MAX_ERRORS) begin
        $display("ERROR cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // ===========================================================================
  // Frame builder
  // ===========================================================================
  typedef struct packed {
    logic [47:0]      dst;
    logic [47:0]      src;
    logic [1:0]       tags;
    logic [2:0][15:0] tpid;
    logic [2:0][15:0] tci;
    logic [15:0]      eth_type;
    logic [3:0]       version;
    logic [3:0]       ihl;
    logic [7:0]       tos;
    logic             dont_frag;
    logic             more_frags;
    logic [12:0]      frag_offset;
    logic [7:0]       ttl;
    logic [7:0]       proto;
    logic [31:0]      ip_src;
    logic [31:0]      ip_dst;
    logic [15:0]      l4_src;
    logic [15:0]      l4_dst;
  } hdr_t;

  function automatic logic [47:0] rand48();
    return {16'($urandom()), $urandom()};
  endfunction

  function automatic logic [15:0] rand_tpid();
    return ($urandom_range(0, 1) == 0) ? 16'h8100 : 16'h88A8;
  endfunction

  // IPv4 header with random fields, no tags, not fragmented
  function automatic hdr_t ip_hdr(input logic [7:0] proto);
    hdr_t h;
    h           = '0;
    h.dst       = rand48();
    h.src       = rand48();
    h.tpid[0]   = rand_tpid();
    h.tpid[1]   = rand_tpid();
    h.tpid[2]   = rand_tpid();
    h.tci[0]    = 16'($urandom());
    h.tci[1]    = 16'($urandom());
    h.tci[2]    = 16'($urandom());
    h.eth_type  = 16'h0800;
    h.version   = 4'd4;
    h.ihl       = 4'd5;
    h.tos       = 8'($urandom());
    h.dont_frag = 1'($urandom());
    h.ttl       = 8'($urandom());
    h.proto     = proto;
    h.ip_src    = $urandom();
    h.ip_dst    = $urandom();
    h.l4_src    = 16'($urandom());
    h.l4_dst    = 16'($urandom());
    return h;
  endfunction

  function automatic hdr_t other_hdr(input logic [15:0] eth_type);
    hdr_t h;
    h          = ip_hdr(8'd6);
    h.eth_type = eth_type;
    return h;
  endfunction

  function automatic void push_be(ref frame_t f, input logic [63:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) begin
      f.push_back(value[8*i+:8]);
    end
  endfunction

  // frame of exactly len bytes, headers cut or padded with random bytes
  function automatic frame_t build_frame(input hdr_t h, input int len);
    frame_t f;
    int     l3;
    push_be(f, 64'(h.dst), 6);
    push_be(f, 64'(h.src), 6);
    for (int t = 0; t < int'(h.tags); t++) begin
      push_be(f, 64'(h.tpid[t]), 2);
      push_be(f, 64'(h.tci[t]), 2);
    end
    push_be(f, 64'(h.eth_type), 2);
    l3 = f.size();
    if (h.eth_type == 16'h0800) begin
      f.push_back({h.version, h.ihl});
      f.push_back(h.tos);
      push_be(f, 64'(len - l3), 2);
      push_be(f, 64'($urandom()), 2);
      f.push_back({1'b0, h.dont_frag, h.more_frags, h.frag_offset[12:8]});
      f.push_back(h.frag_offset[7:0]);
      f.push_back(h.ttl);
      f.push_back(h.proto);
      push_be(f, 64'($urandom()), 2);
      push_be(f, 64'(h.ip_src), 4);
      push_be(f, 64'(h.ip_dst), 4);
      for (int i = 20; i < 4 * int'(h.ihl); i++) begin
        f.push_back(8'($urandom()));
      end
      push_be(f, 64'(h.l4_src), 2);
      push_be(f, 64'(h.l4_dst), 2);
    end
    while (f.size() < len) begin
      f.push_back(8'($urandom()));
    end
    while (f.size() > len) begin
      void'(f.pop_back());
    end
    return f;
  endfunction

  function automatic frame_t raw_frame(input int len);
    return build_frame(other_hdr(16'h88B5), len);
  endfunction

  // ===========================================================================
  // Reference parser
  // ===========================================================================
  function automatic logic [7:0] byte_at(input frame_t f, input int idx);
    return (idx < f.size()) ? f[idx] : 8'h00;
  endfunction

  function automatic logic [15:0] be16(input frame_t f, input int idx);
    return {byte_at(f, idx), byte_at(f, idx + 1)};
  endfunction

  // Key of a frame by the parser rules. deepest is the highest byte offset
  // the key reads or needs present. A frame that has not ended is taken as
  // long enough for every header.
  function automatic void ref_parse(input frame_t f, input bit ended, output inv_key_t key_out,
                                    output int deepest);
    inv_key_t        k;
    int              len;
    int              type_at;
    int              tags;
    int              l3;
    int              l4;
    int              ihl;
    int              need;
    logic     [15:0] eth_type;
    logic     [15:0] tci;
    logic     [12:0] offset;
    logic     [ 7:0] proto;

    len       = ended ? f.size() : 32'h4000_0000;
    k         = '0;
    deepest   = 13;
    k.in_port = 16'(PORT);
    for (int i = 0; i < 6; i++) begin
      k.eth_dst[47-8*i-:8] = byte_at(f, i);
      k.eth_src[47-8*i-:8] = byte_at(f, 6 + i);
    end

    type_at  = 12;
    tags     = 0;
    eth_type = be16(f, type_at);
    while ((tags < 2) && ((eth_type == 16'h8100) || (eth_type == 16'h88A8))) begin
      if (tags == 0) begin
        tci                 = be16(f, type_at + 2);
        k.flags.vlan_tagged = 1'b1;
        k.vlan_pcp          = tci[15:13];
        k.vlan_id           = tci[11:0];
      end
      tags++;
      type_at += 4;
      eth_type = be16(f, type_at);
      deepest  = type_at + 1;
    end
    k.eth_type = eth_type;

    if (eth_type == 16'h0800) begin
      l3      = type_at + 2;
      ihl     = int'(byte_at(f, l3) & 8'h0F);
      deepest = l3;
      if ((byte_at(f, l3) >> 4) != 8'd4 || ihl < 5) begin
        k.flags.header_malformed = 1'b1;
      end else begin
        deepest = l3 + 4 * ihl - 1;
        if (l3 + 4 * ihl > len) begin
          k.flags.header_malformed = 1'b1;
        end else begin
          proto = byte_at(f, l3 + 9);
          offset = {byte_at(f, l3 + 6) & 8'h1F, byte_at(f, l3 + 7)};
          k.ip_tos = byte_at(f, l3 + 1) >> 2;
          k.ip_proto = proto;
          // IPv4-mapped IPv6 form, ::ffff:a.b.c.d
          k.ip_src = {
            80'h0,
            16'hFFFF,
            byte_at(f, l3 + 12),
            byte_at(f, l3 + 13),
            byte_at(f, l3 + 14),
            byte_at(f, l3 + 15)
          };
          k.ip_dst = {
            80'h0,
            16'hFFFF,
            byte_at(f, l3 + 16),
            byte_at(f, l3 + 17),
            byte_at(f, l3 + 18),
            byte_at(f, l3 + 19)
          };
          k.flags.ip_fragment = ((byte_at(f, l3 + 6) & 8'h20) != 0) || (offset != 0);
          l4 = l3 + 4 * ihl;
          need = (proto == 8'd6) ? 20 : (proto == 8'd17) ? 8 : (proto == 8'd1) ? 4 : 0;
          if ((offset == 0) && (need != 0)) begin
            deepest = l4 + need - 1;
            if (l4 + need > len) begin
              k.flags.header_malformed = 1'b1;
            end else if (proto == 8'd1) begin
              k.l4_src = {8'h00, byte_at(f, l4)};
              k.l4_dst = {8'h00, byte_at(f, l4 + 1)};
            end else begin
              k.l4_src = be16(f, l4);
              k.l4_dst = be16(f, l4 + 2);
            end
          end
        end
      end
    end
    key_out = k;
  endfunction

  // ===========================================================================
  // Parse graphs of the specification
  // ===========================================================================
  typedef inv_parse_pkg::inv_parse_state_t state_entry_t;
  typedef inv_parse_pkg::inv_parse_trans_t trans_entry_t;
  typedef inv_parse_pkg::inv_parse_graph_t graph_t;

  // A state table as the specification writes it, in bytes. Transitions
  // fold in the entry of their next state.
  state_entry_t graph_states[32];

  function automatic state_entry_t state_entry(input inv_parse_pkg::inv_header_kind_e kind,
                                               input int look_a, input int look_b,
                                               input int length_at, input logic [7:0] length_mask,
                                               input bit length_by_8, input int length_base);
    state_entry_t entry;
    entry             = '0;
    entry.kind        = kind;
    entry.look_a      = 5'(look_a / 2);
    entry.look_b      = 5'(look_b / 2);
    entry.length_at   = 4'(length_at);
    entry.length_mask = length_mask;
    entry.length_by_8 = length_by_8;
    entry.length_base = 7'(length_base / 2);
    return entry;
  endfunction

  function automatic trans_entry_t trans_entry(input int state, input int state_mask,
                                               input logic [31:0] value, input logic [31:0] mask,
                                               input int next_state);
    trans_entry_t entry;
    entry                   = '0;
    entry.valid             = 1'b1;
    entry.value.state       = 5'(state);
    entry.mask.state        = 5'(state_mask);
    entry.value.lookahead   = value;
    entry.mask.lookahead    = mask;
    entry.action.next_state = 5'(next_state);
    entry.action.next       = graph_states[next_state];
    return entry;
  endfunction

  function automatic void reset_states();
    for (int state = 0; state < 32; state++) begin
      graph_states[state] = '0;
    end
    graph_states[0] = state_entry(inv_parse_pkg::HDR_L2, 0, 0, 0, 8'h00, 1'b0, 0);
    graph_states[1] = state_entry(inv_parse_pkg::HDR_IPV4, 6, 8, 0, 8'h0F, 1'b0, 0);
    graph_states[2] = state_entry(inv_parse_pkg::HDR_PORTS, 0, 2, 0, 8'h00, 1'b0, 20);
    graph_states[3] = state_entry(inv_parse_pkg::HDR_PORTS, 2, 0, 0, 8'h00, 1'b0, 8);
    graph_states[4] = state_entry(inv_parse_pkg::HDR_ICMP, 0, 0, 0, 8'h00, 1'b0, 4);
  endfunction

  // reset graph, specification section 3.5
  function automatic graph_t reset_graph();
    graph_t value;
    reset_states();
    value             = '0;
    value.tpid[0]     = 16'h8100;
    value.tpid[1]     = 16'h88A8;
    value.tpid_enable = 4'b0011;
    value.trans[0]    = trans_entry(0, 5'h1F, 32'h0800_0000, 32'hFFFF_0000, 1);
    value.trans[1]    = trans_entry(1, 5'h1F, 32'h0000_0006, 32'h1FFF_00FF, 2);
    value.trans[2]    = trans_entry(1, 5'h1F, 32'h0000_0011, 32'h1FFF_00FF, 3);
    value.trans[3]    = trans_entry(1, 5'h1F, 32'h0000_0001, 32'h1FFF_00FF, 4);
    return value;
  endfunction

  // IPv6 and VXLAN graph, specification section 3.6
  function automatic graph_t v6_graph();
    graph_t        value;
    int            next_headers[8] = '{0, 43, 60, 44, 51, 6, 17, 58};
    int            next_states [8] = '{6, 6, 6, 8, 7, 2, 3, 4};
    int            group_state [3] = '{5, 6, 8};
    int            group_smask [3] = '{5'h1F, 5'h1E, 5'h1F};
    logic   [31:0] group_mask  [3] = '{32'hFF00_0000, 32'hFF00_0000, 32'hFF00_FFF8};
    value = reset_graph();
    graph_states[5] = state_entry(inv_parse_pkg::HDR_IPV6, 6, 0, 0, 8'h00, 1'b0, 40);
    graph_states[6] = state_entry(inv_parse_pkg::HDR_SKIP, 0, 0, 1, 8'hFF, 1'b1, 8);
    graph_states[7] = state_entry(inv_parse_pkg::HDR_SKIP, 0, 0, 1, 8'hFF, 1'b0, 8);
    graph_states[8] = state_entry(inv_parse_pkg::HDR_IPV6_FRAG, 0, 2, 0, 8'h00, 1'b0, 8);
    graph_states[9] = state_entry(inv_parse_pkg::HDR_TUNNEL, 0, 0, 0, 8'h00, 1'b0, 8);
    // entries 0 to 3 were built before state 5 existed; none points past 4
    value.trans[4] = trans_entry(0, 5'h1F, 32'h86DD_0000, 32'hFFFF_0000, 5);
    for (int group = 0; group < 3; group++) begin
      for (int item = 0; item < 8; item++) begin
        value.trans[5+8*group+item] = trans_entry(
            group_state[group],
            group_smask[group],
            32'(next_headers[item]) << 24,
            group_mask[group],
            next_states[item]
        );
      end
    end
    value.trans[29] = trans_entry(3, 5'h1F, 32'h12B5_0000, 32'hFFFF_0000, 9);
    value.trans[30] = trans_entry(9, 5'h1F, 32'h0800_0000, 32'h0800_0000, 0);
    return value;
  endfunction

  // ===========================================================================
  // Reference parser of the specification, section 3.2
  // ===========================================================================
  // Interprets a graph byte by byte, with the stage schedule of the
  // specification. A frame that has not ended is taken as long.
  typedef struct {
    inv_parse_pkg::inv_header_kind_e kind;
    int                              offset;
    int                              tags;
  } header_t;

  function automatic int usable_stage(input int last_byte);
    if (last_byte < 64) return 1;
    if (last_byte < 128) return 4;
    return 6;
  endfunction

  function automatic void spec_parse(input frame_t f, input bit ended, input graph_t g,
                                     output inv_key_t key_out,
                                     output inv_parse_pkg::inv_parse_info_t info_out);
    inv_key_t                              k;
    inv_parse_pkg::inv_parse_info_t        info;
    header_t                               headers    [$];
    state_entry_t                          entry;
    int                                    state;
    int                                    offset;
    int                                    stage;
    int                                    len;
    int                                    last_byte;
    int                                    length;
    int                                    tags;
    int                                    winner;
    int                                    first_tags;
    int                                    tunnel_at;
    int                                    l2_at;
    int                                    ip_at;
    int                                    l4_at;
    int                                    proto_at;
    int                                    frag_at;
    logic                           [31:0] look;
    logic                           [36:0] match;
    logic                           [15:0] ether_type;
    logic                           [ 7:0] proto;
    logic                           [ 7:0] ttl;
    logic                           [ 2:0] user;
    bit                                    malformed;
    bit                                    incomplete;

    len        = ended ? f.size() : 32'h4000_0000;
    k          = '0;
    info       = '0;
    k.in_port  = 16'(PORT);
    state      = 0;
    entry      = graph_states[0];
    entry.kind = inv_parse_pkg::HDR_L2;
    offset     = 0;
    stage      = 0;
    user       = '0;
    malformed  = 1'b0;
    incomplete = 1'b0;
    first_tags = 0;

    forever begin
      // bytes read and the stage of the step
      if (entry.kind == inv_parse_pkg::HDR_L2) begin
        last_byte = offset + 21;
      end else begin
        last_byte = offset + 2 * int'(entry.look_a) + 1;
        if (offset + 2 * int'(entry.look_b) + 1 > last_byte) begin
          last_byte = offset + 2 * int'(entry.look_b) + 1;
        end
        if (entry.length_mask != 0 && offset + int'(entry.length_at) > last_byte) begin
          last_byte = offset + int'(entry.length_at);
        end
      end
      stage = stage + 1;
      if (last_byte <= 191 && usable_stage(last_byte) > stage) begin
        stage = usable_stage(last_byte);
      end
      if (stage > 10) begin
        incomplete = 1'b1;
        break;
      end
      if (last_byte > 191) begin
        incomplete = 1'b1;
        break;
      end

      // length and lookahead
      tags = 0;
      if (entry.kind == inv_parse_pkg::HDR_L2) begin
        for (int t = 0; t < 2; t++) begin
          logic [15:0] word;
          bit          found;
          word  = be16(f, offset + 12 + 4 * t);
          found = 1'b0;
          for (int i = 0; i < 4; i++) begin
            found |= g.tpid_enable[i] && (g.tpid[i] == word);
          end
          if (tags == t && found) tags++;
        end
        ether_type = be16(f, offset + 12 + 4 * tags);
        look       = {ether_type, 16'h0000};
        length     = 14 + 4 * tags;
        if (stage == 1) first_tags = tags;
      end else begin
        look = {be16(f, offset + 2 * int'(entry.look_a)), be16(f, offset + 2 * int'(entry.look_b))};
        length = int'(byte_at(f, offset + int'(entry.length_at)) & entry.length_mask) *
            (entry.length_by_8 ? 8 : 4) + 2 * int'(entry.length_base);
      end

      // header checks
      if (offset + length > 192) begin
        incomplete = 1'b1;
        break;
      end
      if (offset + length > len) begin
        malformed = 1'b1;
        break;
      end
      if (entry.kind == inv_parse_pkg::HDR_IPV4 && ((byte_at(
              f, offset
          ) >> 4) != 8'd4 || (byte_at(
              f, offset
          ) & 8'h0F) < 8'd5)) begin
        malformed = 1'b1;
        break;
      end
      if (entry.kind == inv_parse_pkg::HDR_IPV6 && (byte_at(f, offset) >> 4) != 8'd6) begin
        malformed = 1'b1;
        break;
      end

      // transition
      match  = {5'(state), look};
      winner = -1;
      for (int index = 0; index < 64; index++) begin
        if (winner < 0 && g.trans[index].valid
            && ((match & g.trans[index].mask) == (g.trans[index].value & g.trans[index].mask))) begin
          winner = index;
        end
      end
      if (winner >= 0 && g.trans[winner].action.malformed) begin
        user |= g.trans[winner].action.user;
        malformed = 1'b1;
        break;
      end
      headers.push_back('{kind: entry.kind, offset: offset, tags: tags});
      if (winner < 0) break;
      user |= g.trans[winner].action.user;
      if (g.trans[winner].action.last) break;
      state  = int'(g.trans[winner].action.next_state);
      entry  = g.trans[winner].action.next;
      offset = offset + length;
    end

    // innermost headers after the last tunnel header
    tunnel_at = -1;
    l2_at     = -1;
    ip_at     = -1;
    l4_at     = -1;
    proto_at  = -1;
    frag_at   = -1;
    for (int i = 0; i < headers.size(); i++) begin
      if (headers[i].kind == inv_parse_pkg::HDR_TUNNEL) tunnel_at = i;
    end
    for (int i = tunnel_at + 1; i < headers.size(); i++) begin
      unique case (headers[i].kind)
        inv_parse_pkg::HDR_L2: l2_at = i;
        inv_parse_pkg::HDR_IPV4, inv_parse_pkg::HDR_IPV6: begin
          ip_at    = i;
          proto_at = -1;
          frag_at  = -1;
        end
        inv_parse_pkg::HDR_SKIP: proto_at = i;
        inv_parse_pkg::HDR_IPV6_FRAG: begin
          proto_at = i;
          frag_at  = i;
        end
        inv_parse_pkg::HDR_PORTS, inv_parse_pkg::HDR_ICMP: l4_at = i;
        default: ;
      endcase
    end

    if (tunnel_at >= 0) begin
      int at;
      at             = headers[tunnel_at].offset;
      k.flags.tunnel = 1'b1;
      k.tun_vni      = {byte_at(f, at + 4), byte_at(f, at + 5), byte_at(f, at + 6)};
    end
    if (l2_at >= 0) begin
      int          at;
      logic [15:0] tci;
      at = headers[l2_at].offset;
      for (int i = 0; i < 6; i++) begin
        k.eth_dst[47-8*i-:8] = byte_at(f, at + i);
        k.eth_src[47-8*i-:8] = byte_at(f, at + 6 + i);
      end
      k.eth_type = be16(f, at + 12 + 4 * headers[l2_at].tags);
      if (headers[l2_at].tags > 0) begin
        tci                 = be16(f, at + 14);
        k.flags.vlan_tagged = 1'b1;
        k.vlan_pcp          = tci[15:13];
        k.vlan_id           = tci[11:0];
      end
    end
    if (ip_at >= 0) begin
      int at;
      at = headers[ip_at].offset;
      if (headers[ip_at].kind == inv_parse_pkg::HDR_IPV4) begin
        k.ip_src = {80'h0, 16'hFFFF, be16(f, at + 12), be16(f, at + 14)};
        k.ip_dst = {80'h0, 16'hFFFF, be16(f, at + 16), be16(f, at + 18)};
        k.ip_tos = 6'(byte_at(f, at + 1) >> 2);
        proto = byte_at(f, at + 9);
        ttl = byte_at(f, at + 8);
        k.flags.ip_fragment = byte_at(f, at + 6) [5] ||
            ({byte_at(f, at + 6) [4:0], byte_at(f, at + 7)} != 0);
        info.ip_kind = inv_parse_pkg::IP_V4;
      end else begin
        for (int i = 0; i < 16; i++) begin
          k.ip_src[127-8*i-:8] = byte_at(f, at + 8 + i);
          k.ip_dst[127-8*i-:8] = byte_at(f, at + 24 + i);
        end
        k.ip_tos   = {byte_at(f, at) [3:0], byte_at(f, at + 1) [7:6]};
        k.ip_label = {byte_at(f, at + 1) [3:0], byte_at(f, at + 2), byte_at(f, at + 3)};
        proto      = (proto_at >= 0) ? byte_at(f, headers[proto_at].offset) : byte_at(f, at + 6);
        ttl        = byte_at(f, at + 7);
        if (frag_at >= 0) begin
          int fat;
          fat = headers[frag_at].offset;
          k.flags.ip_fragment = byte_at(f, fat + 3) [0] ||
              ({byte_at(f, fat + 2), byte_at(f, fat + 3) [7:3]} != 0);
        end
        info.ip_kind = inv_parse_pkg::IP_V6;
      end
      k.ip_proto     = proto;
      info.ip_offset = 7'(at / 2);
      info.ttl_low   = ttl <= 8'd1;
      if (l4_at >= 0) begin
        int lat;
        lat = headers[l4_at].offset;
        if (headers[l4_at].kind == inv_parse_pkg::HDR_ICMP) begin
          k.l4_src = {8'h00, byte_at(f, lat)};
          k.l4_dst = {8'h00, byte_at(f, lat + 1)};
        end else begin
          k.l4_src = be16(f, lat);
          k.l4_dst = be16(f, lat + 2);
          if (proto == 8'd6 || proto == 8'd17) begin
            info.l4_kind   = (proto == 8'd6) ? inv_parse_pkg::L4_TCP : inv_parse_pkg::L4_UDP;
            info.l4_offset = 7'(lat / 2);
          end
        end
      end
    end
    k.flags.user             = user;
    k.flags.header_malformed = malformed;
    k.flags.parse_incomplete = incomplete;
    info.outer_tags          = 2'(first_tags);
    info.tunnel              = tunnel_at >= 0;
    key_out                  = k;
    info_out                 = info;
  endfunction

  // ===========================================================================
  // Stimulus, one entry a cycle
  // ===========================================================================
  typedef struct packed {
    logic              rst_n;
    logic              enable;
    logic              valid;
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
    logic              copy;
  } cycle_t;

  cycle_t stim[$];
  logic stim_enable = 1'b1;
  logic stim_copy = 1'b0;
  bit copy_is_reset[2] = '{1'b1, 1'b1};

  function automatic cycle_t idle_cycle();
    cycle_t item;
    item.rst_n  = 1'b1;
    item.enable = stim_enable;
    item.valid  = 1'b0;
    item.data   = rand_beat();
    item.keep   = KEEP_W'({$urandom(), $urandom()});
    item.last   = 1'($urandom());
    item.user   = 1'($urandom());
    item.copy   = stim_copy;
    return item;
  endfunction

  function automatic void push_idle(input int count);
    for (int i = 0; i < count; i++) begin
      stim.push_back(idle_cycle());
    end
  endfunction

  // Bytes past tkeep and the data of idle cycles are random. first_gap idle
  // cycles follow the first beat, up to gap idle cycles every later beat,
  // and up to tail_gap, when given, every beat from beat 2 on. Returns the
  // cycle of the first beat.
  function automatic int push_frame(input frame_t f, input bit user = 1'b0, input int first_gap = 0,
                                    input int gap = 0, input bit noisy_user = 1'b0,
                                    input int tail_gap = -1);
    int beats;
    int start;
    int bytes;
    start = stim.size();
    beats = (f.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int b = 0; b < beats; b++) begin
      cycle_t item;
      item       = idle_cycle();
      item.valid = 1'b1;
      item.last  = (b == beats - 1);
      item.user  = item.last ? user : (noisy_user && 1'($urandom()));
      bytes      = f.size() - b * BEAT_BYTES;
      if (bytes > BEAT_BYTES) begin
        bytes = BEAT_BYTES;
      end
      item.keep = '0;
      for (int i = 0; i < bytes; i++) begin
        item.keep[i]      = 1'b1;
        item.data[8*i+:8] = f[b*BEAT_BYTES+i];
      end
      stim.push_back(item);
      if (!item.last) begin
        if (b == 0 && first_gap > 0) begin
          push_idle(first_gap);
        end else if (b >= 2 && tail_gap >= 0) begin
          push_idle($urandom_range(0, tail_gap));
        end else if (gap > 0) begin
          push_idle($urandom_range(0, gap));
        end
      end
    end
    return start;
  endfunction

  // one beat of a frame, as push_frame sends it
  function automatic void push_beat(input frame_t f, input int b);
    cycle_t item;
    int     beats;
    int     bytes;
    beats      = (f.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    item       = idle_cycle();
    item.valid = 1'b1;
    item.last  = (b == beats - 1);
    item.user  = 1'b0;
    bytes      = f.size() - b * BEAT_BYTES;
    if (bytes > BEAT_BYTES) begin
      bytes = BEAT_BYTES;
    end
    item.keep = '0;
    for (int i = 0; i < bytes; i++) begin
      item.keep[i]      = 1'b1;
      item.data[8*i+:8] = f[b*BEAT_BYTES+i];
    end
    stim.push_back(item);
  endfunction

  function automatic void push_reset(input int count);
    for (int i = 0; i < count; i++) begin
      cycle_t item;
      item       = idle_cycle();
      item.rst_n = 1'b0;
      stim.push_back(item);
    end
  endfunction

  // reset over cycles already built, the frames keep streaming through it
  function automatic void overlay_reset(input int at, input int count);
    for (int i = at; i < at + count && i < stim.size(); i++) begin
      stim[i].rst_n = 1'b0;
    end
  endfunction

  function automatic void overlay_enable(input int at, input int count, input logic value);
    for (int i = at; i < at + count && i < stim.size(); i++) begin
      stim[i].enable = value;
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  typedef enum int {
    M_RESYNC,
    M_START,
    M_WRITE,
    M_SKIP
  } model_state_e;

  typedef struct {
    inv_key_req_t req;
    int           first_cycle;
    int           len;
  } key_expect_t;

  model_state_e              m_state;
  int                        m_len;
  logic          [SEQ_W-1:0] m_seq;
  logic          [SEQ_W-1:0] m_frame_seq;
  inv_in_drop_e              m_skip;

  logic                      exp_beat_valid   [4];
  inv_beat_t                 exp_beat         [4];
  inv_port_cnt_t             exp_cnt          [4];
  key_expect_t               key_expect       [$];

  // totals from the model and from the design outputs
  int unsigned               m_frames;
  int unsigned               m_bytes;
  int unsigned               m_drops          [5];
  int unsigned               d_frames;
  int unsigned               d_bytes;
  int unsigned               d_drops          [5];
  int unsigned               d_keys;
  int unsigned               d_written;
  int unsigned               d_marked;
  int unsigned               d_max_key_lat;

  // the same since the last reset, for the accounting identities
  int unsigned               e_frames;
  int unsigned               e_drops;
  int unsigned               e_keys;
  int unsigned               e_written;
  int unsigned               e_marked;

  // totals a sequence expects from its own frame list, -1 when not given
  int                        want_frames = -1;
  int                        want_keys = -1;
  int                        want_drops       [5] = '{-1, -1, -1, -1, -1};

  function automatic void expect_totals(input int frames, input int keys, input int runt,
                                        input int mac_err, input int oversize, input int not_ready);
    want_frames   = frames;
    want_keys     = keys;
    want_drops[1] = runt;
    want_drops[2] = mac_err;
    want_drops[3] = oversize;
    want_drops[4] = not_ready;
  endfunction

  function automatic void model_flush();
    for (int i = 0; i < 4; i++) begin
      exp_beat_valid[i] = 1'b0;
      exp_cnt[i]        = '0;
    end
    key_expect.delete();
    frame_starts.delete();
    e_frames    = 0;
    e_drops     = 0;
    e_keys      = 0;
    e_written   = 0;
    e_marked    = 0;
    m_state     = M_RESYNC;
    m_len       = 0;
    m_seq       = '0;
    m_frame_seq = '0;
    m_skip      = DROP_NONE;
  endfunction

  function automatic void model_count(input int at, input inv_in_drop_e reason);
    inv_port_cnt_t value;
    int            bytes;
    bytes                = (m_len > int'(LEN_LIMIT)) ? int'(LEN_LIMIT) : m_len;
    value                = '0;
    value.frame_in       = 1'b1;
    value.bytes_in       = LEN_W'(bytes);
    value.drop_runt      = (reason == DROP_RUNT);
    value.drop_mac_err   = (reason == DROP_MAC_ERR);
    value.drop_oversize  = (reason == DROP_OVERSIZE);
    value.drop_not_ready = (reason == DROP_NOT_READY);
    exp_cnt[(at+2)%4]    = value;
  endfunction

  function automatic void model_beat(input int at, input cycle_t item, input bit first,
                                     input bit last, input logic [SEQ_W-1:0] seq,
                                     input inv_in_drop_e drop);
    inv_beat_t value;
    value.data               = item.data;
    value.keep               = item.keep;
    value.first              = first;
    value.last               = last;
    value.seq                = seq;
    value.drop               = drop;
    exp_beat_valid[(at+2)%4] = 1'b1;
    exp_beat[(at+2)%4]       = value;
  endfunction

  // the whole frame from its first beat on, as the stimulus will send it
  int unsigned reference_agree;
  int          frame_starts    [$][2];
  int unsigned key_tunnel;
  int unsigned key_incomplete;
  int unsigned key_malformed;
  int unsigned key_ipv6;

  function automatic void model_key(input int at, input logic [SEQ_W-1:0] seq);
    key_expect_t                    entry;
    frame_t                         f;
    bit                             ended;
    inv_key_t                       parsed;
    inv_key_t                       release_key;
    inv_parse_pkg::inv_parse_info_t info;
    int                             deepest;
    entry.first_cycle = at;
    ended = 1'b0;
    for (int i = at; i < stim.size() && stim[i].rst_n && !ended; i++) begin
      if (stim[i].valid) begin
        for (int b = 0; b < int'(BEAT_BYTES); b++) begin
          if (stim[i].keep[b]) begin
            f.push_back(stim[i].data[8*b+:8]);
          end
        end
        if (stim[i].last) begin
          ended = 1'b1;
        end
      end
    end
    spec_parse(f, ended, graph[stim[at].copy], parsed, info);
    // the release 1.0 parser and the graph reference agree on the reset graph
    if (copy_is_reset[stim[at].copy]) begin
      ref_parse(f, ended, release_key, deepest);
      check(release_key == parsed, $sformatf(
            "references differ on seq %0d\n  release %h\n  graph   %h", seq, release_key, parsed));
      reference_agree++;
    end
    frame_starts.push_back('{at, int'(stim[at].copy)});
    entry.len      = f.size();
    entry.req      = '0;
    entry.req.src  = PORT;
    entry.req.seq  = seq;
    entry.req.meta = META_W'(info);
    entry.req.key  = parsed;
    key_expect.push_back(entry);
  endfunction

  // Frame handling rules, applied to the beat of one cycle. Drop reasons
  // count in the order not-ready, oversize, MAC error, runt.
  function automatic void model_cycle(input int at, input cycle_t item);
    int bytes;
    if (!item.rst_n) begin
      model_flush();
      return;
    end
    if (!item.valid) begin
      return;
    end
    bytes = $countones(item.keep);
    unique case (m_state)
      M_RESYNC: begin
        if (item.last) begin
          m_state = M_START;
        end
      end
      M_START: begin
        m_len = bytes;
        if (!item.enable) begin
          if (item.last) begin
            model_count(at, DROP_NOT_READY);
          end else begin
            m_state = M_SKIP;
            m_skip  = DROP_NOT_READY;
          end
        end else if (item.last && item.user) begin
          model_count(at, DROP_MAC_ERR);
        end else if (item.last && m_len < int'(FRAME_MIN_BYTES)) begin
          model_count(at, DROP_RUNT);
        end else begin
          model_beat(at, item, 1'b1, item.last, m_seq, DROP_NONE);
          model_key(at, m_seq);
          m_frame_seq = m_seq;
          m_seq       = m_seq + 1'b1;
          if (item.last) begin
            model_count(at, DROP_NONE);
          end else begin
            m_state = M_WRITE;
          end
        end
      end
      M_WRITE: begin
        m_len += bytes;
        if (m_len > int'(FRAME_MAX_BYTES)) begin
          model_beat(at, item, 1'b0, 1'b1, m_frame_seq, DROP_OVERSIZE);
          if (item.last) begin
            model_count(at, DROP_OVERSIZE);
            m_state = M_START;
          end else begin
            m_state = M_SKIP;
            m_skip  = DROP_OVERSIZE;
          end
        end else if (item.last) begin
          model_beat(at, item, 1'b0, 1'b1, m_frame_seq, item.user ? DROP_MAC_ERR : DROP_NONE);
          model_count(at, item.user ? DROP_MAC_ERR : DROP_NONE);
          m_state = M_START;
        end else begin
          model_beat(at, item, 1'b0, 1'b0, m_frame_seq, DROP_NONE);
        end
      end
      M_SKIP: begin
        m_len += bytes;
        if (item.last) begin
          model_count(at, m_skip);
          m_state = M_START;
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================
  function automatic logic [BEAT_W-1:0] keep_mask(input logic [KEEP_W-1:0] keep);
    logic [BEAT_W-1:0] mask;
    for (int i = 0; i < KEEP_W; i++) begin
      mask[8*i+:8] = {8{keep[i]}};
    end
    return mask;
  endfunction

  function automatic void check_outputs();
    int        slot;
    inv_beat_t want;
    slot = cycle % 4;

    check(beat_valid === exp_beat_valid[slot], $sformatf(
          "beat_valid %0b, expected %0b", beat_valid, exp_beat_valid[slot]));
    if (beat_valid === 1'b1 && exp_beat_valid[slot]) begin
      want = exp_beat[slot];
      check(beat.keep === want.keep, "beat keep");
      check((beat.data & keep_mask(want.keep)) === (want.data & keep_mask(want.keep)), "beat data");
      check(beat.first === want.first && beat.last === want.last, $sformatf(
            "beat first/last %0b%0b, expected %0b%0b", beat.first, beat.last, want.first, want.last
            ));
      check(beat.seq === want.seq, $sformatf("beat seq %0d, expected %0d", beat.seq, want.seq));
      check(beat.drop === want.drop, $sformatf(
            "beat drop %s, expected %s", beat.drop.name(), want.drop.name()));
    end
    if (beat_valid === 1'b1) begin
      d_written += beat.first;
      d_marked += beat.last && (beat.drop != DROP_NONE);
      e_written += beat.first;
      e_marked += beat.last && (beat.drop != DROP_NONE);
    end

    check(cnt === exp_cnt[slot], $sformatf(
          "cnt frame_in %0b bytes %0d drops %0b%0b%0b%0b, expected %0b %0d %0b%0b%0b%0b",
          cnt.frame_in,
          cnt.bytes_in,
          cnt.drop_runt,
          cnt.drop_mac_err,
          cnt.drop_oversize,
          cnt.drop_not_ready,
          exp_cnt[slot].frame_in,
          exp_cnt[slot].bytes_in,
          exp_cnt[slot].drop_runt,
          exp_cnt[slot].drop_mac_err,
          exp_cnt[slot].drop_oversize,
          exp_cnt[slot].drop_not_ready
          ));
    if (cnt.frame_in === 1'b1) begin
      d_frames++;
      e_frames++;
      d_bytes += cnt.bytes_in;
    end
    e_drops += cnt.drop_runt + cnt.drop_mac_err + cnt.drop_oversize + cnt.drop_not_ready;
    d_drops[int'(DROP_RUNT)] += cnt.drop_runt;
    d_drops[int'(DROP_MAC_ERR)] += cnt.drop_mac_err;
    d_drops[int'(DROP_OVERSIZE)] += cnt.drop_oversize;
    d_drops[int'(DROP_NOT_READY)] += cnt.drop_not_ready;

    if (exp_cnt[slot].frame_in) begin
      m_frames++;
      m_bytes += exp_cnt[slot].bytes_in;
    end
    m_drops[int'(DROP_RUNT)] += exp_cnt[slot].drop_runt;
    m_drops[int'(DROP_MAC_ERR)] += exp_cnt[slot].drop_mac_err;
    m_drops[int'(DROP_OVERSIZE)] += exp_cnt[slot].drop_oversize;
    m_drops[int'(DROP_NOT_READY)] += exp_cnt[slot].drop_not_ready;
    exp_beat_valid[slot] = 1'b0;
    exp_cnt[slot]        = '0;

    // A frame bound to a copy keeps it busy from the rx register to stage
    // 10. Busy may also be set by any beat sampled with that copy.
    check(!$isunknown(graph_busy), "graph_busy known");
    while (frame_starts.size() > 0 && frame_starts[0][0] + 12 < int'(cycle)) begin
      void'(frame_starts.pop_front());
    end
    for (int copy = 0; copy < 2; copy++) begin
      bit must;
      bit may;
      must = 1'b0;
      may  = 1'b0;
      foreach (frame_starts[i]) begin
        if (frame_starts[i][1] == copy && int'(cycle) >= frame_starts[i][0] + 1
            && int'(cycle) <= frame_starts[i][0] + 10) begin
          must = 1'b1;
        end
      end
      for (int back = 1; back <= 10; back++) begin
        if (int'(cycle) - back >= 0 && int'(cycle) - back < stim.size()) begin
          may |= stim[cycle-back].valid && stim[cycle-back].rst_n && (stim[cycle-back].copy == copy);
        end
      end
      check(!must || graph_busy[copy] === 1'b1, $sformatf(
            "copy %0d not busy with a frame in the stages", copy));
      check(!graph_busy[copy] || may || must, $sformatf("copy %0d busy without a frame", copy));
    end

    check(!$isunknown(key_valid), "key_valid known");
    if (key_valid === 1'b1) begin
      key_expect_t                    entry;
      inv_parse_pkg::inv_parse_info_t got_info;
      d_keys++;
      e_keys++;
      if (key_expect.size() == 0) begin
        check(1'b0, "key without a frame");
      end else begin
        entry = key_expect.pop_front();
        if (int'(cycle) - entry.first_cycle > int'(d_max_key_lat)) begin
          d_max_key_lat = cycle - entry.first_cycle;
        end
        check(int'(cycle) == entry.first_cycle + int'(KEY_LAT), $sformatf(
              "key of seq %0d at %0d cycles after its first beat, expected %0d",
              entry.req.seq,
              int'(cycle) - entry.first_cycle,
              KEY_LAT
              ));
        key_tunnel += key.key.flags.tunnel;
        key_incomplete += key.key.flags.parse_incomplete;
        key_malformed += key.key.flags.header_malformed;
        got_info =
            inv_parse_pkg::inv_parse_info_t'(key.meta[$bits(inv_parse_pkg::inv_parse_info_t)-1:0]);
        key_ipv6 += (got_info.ip_kind == inv_parse_pkg::IP_V6);
        check(key.src === entry.req.src, "key src");
        check(key.seq === entry.req.seq, $sformatf(
              "key seq %0d, expected %0d", key.seq, entry.req.seq));
        check(key.meta === entry.req.meta, $sformatf(
              "key meta of seq %0d %h, expected %h", key.seq, key.meta, entry.req.meta));
        check(key.key === entry.req.key, $sformatf(
              "key of seq %0d, %0d bytes\n  got      %h\n  expected %h",
              key.seq,
              entry.len,
              key.key,
              entry.req.key
              ));
      end
    end
  endfunction

  // ===========================================================================
  // Test sequences
  // ===========================================================================
  logic [7:0] protos[8] = '{8'd6, 8'd17, 8'd1, 8'd47, 8'd50, 8'd0, 8'd255, 8'd132};

  function automatic int pick_len();
    int lens[12] = '{60, 61, 63, 64, 65, 100, 127, 128, 129, 200, 1500, 9216};
    if ($urandom_range(0, 3) == 0) begin
      return $urandom_range(60, 600);
    end
    return lens[$urandom_range(0, 11)];
  endfunction

  // one frame of any kind, used by the mixed sequences
  function automatic hdr_t random_hdr();
    hdr_t h;
    h = ip_hdr(protos[$urandom_range(0, 7)]);
    h.tags = 2'($urandom_range(0, 3));
    if ($urandom_range(0, 3) == 0) begin
      h.ihl = 4'($urandom_range(5, 15));
    end
    if ($urandom_range(0, 7) == 0) begin
      h.more_frags  = 1'($urandom());
      h.frag_offset = ($urandom_range(0, 1) == 0) ? '0 : 13'($urandom());
    end
    if ($urandom_range(0, 15) == 0) begin
      h.version = 4'($urandom());
      h.ihl     = 4'($urandom());
    end
    if ($urandom_range(0, 5) == 0) begin
      h.eth_type = ($urandom_range(0, 1) == 0) ? 16'h86DD : 16'($urandom());
    end
    return h;
  endfunction

  function automatic void seq_parse_basic();
    logic [15:0] types[5] = '{16'h86DD, 16'h0806, 16'h88CC, 16'h8847, 16'h9100};
    for (int i = 0; i < 200; i++) begin
      hdr_t h;
      if (i % 4 == 3) begin
        h = other_hdr(types[$urandom_range(0, 4)]);
      end else begin
        h = ip_hdr(protos[i%8]);
      end
      void'(push_frame(build_frame(h, pick_len())));
      push_idle($urandom_range(0, 3));
    end
  endfunction

  function automatic void seq_vlan();
    for (int tags = 1; tags <= 3; tags++) begin
      for (int combo = 0; combo < 8; combo++) begin
        for (int kind = 0; kind < 3; kind++) begin
          hdr_t h;
          h         = (kind == 2) ? other_hdr(16'h86DD) : ip_hdr((kind == 0) ? 8'd6 : 8'd17);
          h.tags    = 2'(tags);
          h.tpid[0] = combo[0] ? 16'h88A8 : 16'h8100;
          h.tpid[1] = combo[1] ? 16'h88A8 : 16'h8100;
          h.tpid[2] = combo[2] ? 16'h88A8 : 16'h8100;
          void'(push_frame(build_frame(h, pick_len())));
          push_idle($urandom_range(0, 2));
        end
      end
    end
    // a TPID that is not a tag, and a tag inside an untagged type
    for (int i = 0; i < 8; i++) begin
      hdr_t h;
      h         = ip_hdr(8'd6);
      h.tags    = 2'd1;
      h.tpid[0] = (i < 4) ? 16'h9100 : 16'h8100;
      h.tci[0]  = (i % 2 == 0) ? 16'h88A8 : 16'hFFFF;
      void'(push_frame(build_frame(h, 80)));
    end
  endfunction

  function automatic void seq_ip_options();
    logic [7:0] l4_protos[3] = '{8'd6, 8'd17, 8'd1};
    int         sizes    [3] = '{20, 8, 4};
    for (int tags = 0; tags <= 2; tags++) begin
      for (int ihl = 5; ihl <= 15; ihl++) begin
        for (int p = 0; p < 3; p++) begin
          hdr_t h;
          int   need;
          h      = ip_hdr(l4_protos[p]);
          h.tags = 2'(tags);
          h.ihl  = 4'(ihl);
          need   = 14 + 4 * tags + 4 * ihl + sizes[p];
          void'(push_frame(build_frame(h, (need < 60) ? 60 : need)));
          if (need - 1 >= 60) begin
            void'(push_frame(build_frame(h, need - 1)));
          end
          void'(push_frame(build_frame(h, need + $urandom_range(1, 300))));
          push_idle($urandom_range(0, 1));
        end
      end
    end
  endfunction

  function automatic void seq_fragments();
    logic [ 7:0] l4_protos[4] = '{8'd6, 8'd17, 8'd1, 8'd47};
    logic [12:0] offsets  [4] = '{13'd0, 13'd1, 13'd185, 13'h1FFF};
    for (int tags = 0; tags <= 2; tags++) begin
      for (int p = 0; p < 4; p++) begin
        for (int mf = 0; mf <= 1; mf++) begin
          for (int o = 0; o < 4; o++) begin
            hdr_t h;
            h             = ip_hdr(l4_protos[p]);
            h.tags        = 2'(tags);
            h.more_frags  = 1'(mf);
            h.frag_offset = offsets[o];
            h.ihl         = 4'($urandom_range(5, 15));
            void'(push_frame(build_frame(h, $urandom_range(60, 200))));
            push_idle($urandom_range(0, 1));
          end
        end
      end
    end
  endfunction

  function automatic void seq_truncated();
    logic [7:0] l4_protos[3] = '{8'd6, 8'd17, 8'd1};
    // options cut: two tags and IHL 15 end the header at byte 82
    for (int len = 60; len <= 105; len++) begin
      hdr_t h;
      h      = ip_hdr(l4_protos[len%3]);
      h.tags = 2'd2;
      h.ihl  = 4'd15;
      void'(push_frame(build_frame(h, len)));
    end
    // transport header cut at every length, one tag and IHL 10
    for (int p = 0; p < 3; p++) begin
      for (int len = 60; len <= 82; len++) begin
        hdr_t h;
        h      = ip_hdr(l4_protos[p]);
        h.tags = 2'd1;
        h.ihl  = 4'd10;
        void'(push_frame(build_frame(h, len)));
      end
    end
    // bad version or IHL
    for (int i = 0; i < 32; i++) begin
      hdr_t h;
      h         = ip_hdr(8'd6);
      h.tags    = 2'($urandom_range(0, 2));
      h.version = (i < 16) ? 4'(i) : 4'd4;
      h.ihl     = (i < 16) ? 4'd5 : 4'(i - 16);
      void'(push_frame(build_frame(h, $urandom_range(60, 130))));
    end
  endfunction

  function automatic void seq_runt_limits();
    int lens[14] = '{1, 13, 14, 30, 59, 60, 61, 59, 63, 64, 65, 59, 59, 60};
    for (int i = 0; i < 14; i++) begin
      void'(push_frame(build_frame(ip_hdr(8'd6), lens[i])));
      push_idle(i % 3);
      void'(push_frame(raw_frame(lens[i])));
    end
    expect_totals(28, 12, 16, 0, 0, 0);
  endfunction

  function automatic void seq_mac_error();
    int lens[11] = '{20, 59, 60, 64, 65, 128, 129, 300, 1514, 9216, 61};
    for (int i = 0; i < 11; i++) begin
      void'(push_frame(build_frame(ip_hdr(8'd17), lens[i]), 1'b1));
      void'(push_frame(build_frame(ip_hdr(8'd6), pick_len())));
      // tuser counts only with tlast
      void'(push_frame(
          build_frame(ip_hdr(8'd1), (lens[i] > 2000) ? 300 : lens[i] + 200), 1'b0, 0, 0, 1'b1
      ));
      push_idle(i % 2);
    end
    // the one-beat errored frames (20, 59, 60, 64, 61) leave no key
    expect_totals(33, 28, 0, 11, 0, 0);
  endfunction

  function automatic void seq_oversize();
    int lens[8] = '{9216, 9217, 9280, 9281, 20000, 9215, 9344, 9300};
    for (int i = 0; i < 8; i++) begin
      void'(push_frame(build_frame(ip_hdr(8'd6), lens[i])));
      void'(push_frame(build_frame(ip_hdr(8'd17), 64)));
      void'(push_frame(build_frame(ip_hdr(8'd6), 200)));
    end
    // oversize outranks a MAC error, jabbers back to back
    void'(push_frame(build_frame(ip_hdr(8'd6), 9300), 1'b1));
    void'(push_frame(build_frame(ip_hdr(8'd6), 9216), 1'b1));
    void'(push_frame(build_frame(ip_hdr(8'd6), 20000)));
    void'(push_frame(build_frame(ip_hdr(8'd6), 20000)));
    void'(push_frame(build_frame(ip_hdr(8'd6), 60)));
    expect_totals(29, 29, 0, 1, 9, 0);
  endfunction

  function automatic void seq_not_ready();
    int lens[6] = '{60, 59, 200, 20000, 64, 129};
    for (int i = 0; i < 6; i++) begin
      int at;
      stim_enable = 1'b0;
      void'(push_frame(build_frame(ip_hdr(8'd6), lens[i]), 1'(i % 2)));
      stim_enable = 1'b1;
      void'(push_frame(build_frame(ip_hdr(8'd6), lens[i])));
      // ready rising inside a refused frame, falling inside an accepted one
      stim_enable = 1'b0;
      at = push_frame(build_frame(ip_hdr(8'd17), 300));
      overlay_enable(at + 1, 4, 1'b1);
      stim_enable = 1'b1;
      at = push_frame(build_frame(ip_hdr(8'd17), 300));
      overlay_enable(at + 1, 4, 1'b0);
      push_idle(i);
    end
    expect_totals(24, 11, 1, 0, 1, 12);
  endfunction

  function automatic void seq_reset_mid_frame();
    int at;
    // reset inside a frame that keeps streaming: its tail is discarded
    void'(push_frame(build_frame(ip_hdr(8'd6), 150)));
    at = push_frame(build_frame(ip_hdr(8'd6), 640));
    overlay_reset(at + 3, 3);
    void'(push_frame(build_frame(ip_hdr(8'd17), 100)));
    void'(push_frame(build_frame(ip_hdr(8'd1), 60)));
    push_idle(3);

    // a frame in the first cycle after reset is taken as a tail
    push_reset(2);
    void'(push_frame(build_frame(ip_hdr(8'd6), 200)));
    void'(push_frame(build_frame(ip_hdr(8'd6), 64)));
    void'(push_frame(build_frame(ip_hdr(8'd17), 300)));
    push_idle(2);

    // one-cycle reset while a key is in flight
    at = push_frame(build_frame(ip_hdr(8'd6), 64));
    void'(push_frame(build_frame(ip_hdr(8'd6), 64)));
    overlay_reset(at + 2, 1);
    void'(push_frame(build_frame(ip_hdr(8'd6), 90)));
    void'(push_frame(build_frame(ip_hdr(8'd6), 61)));

    // reset on a tlast beat: the next frame is the resync tail
    at = push_frame(build_frame(ip_hdr(8'd6), 128));
    overlay_reset(at + 1, 1);
    void'(push_frame(build_frame(ip_hdr(8'd6), 64)));
    void'(push_frame(build_frame(ip_hdr(8'd17), 64)));

    // reset during a not-ready frame and during an oversize tail
    stim_enable = 1'b0;
    at = push_frame(build_frame(ip_hdr(8'd6), 1000));
    stim_enable = 1'b1;
    overlay_reset(at + 5, 2);
    void'(push_frame(build_frame(ip_hdr(8'd6), 70)));
    at = push_frame(build_frame(ip_hdr(8'd6), 12000));
    overlay_reset(at + 150, 4);
    void'(push_frame(build_frame(ip_hdr(8'd6), 70)));
    void'(push_frame(build_frame(ip_hdr(8'd6), 65)));
  endfunction

  function automatic void seq_back_to_back();
    // one-beat frames on every cycle, a key every cycle
    for (int i = 0; i < 300; i++) begin
      void'(push_frame(build_frame(random_hdr(), $urandom_range(60, 64))));
    end
    for (int i = 0; i < 300; i++) begin
      int len;
      len = $urandom_range(56, 400);
      void'(push_frame(build_frame(random_hdr(), len), ($urandom_range(0, 15) == 0)));
    end
  endfunction

  function automatic void seq_gaps();
    for (int i = 0; i < 400; i++) begin
      hdr_t h;
      int   first_gap;
      h = random_hdr();
      if (i % 2 == 0) begin
        h.tags     = 2'd2;
        h.ihl      = 4'($urandom_range(10, 15));
        h.eth_type = 16'h0800;
        h.version  = 4'd4;
      end
      // beats 1 and 2 come by the latest cycles of the stream rules, later
      // beats with any gap
      first_gap = $urandom_range(1, 2);
      void'(push_frame(
          build_frame(
              h, $urandom_range(60, 400)
          ),
          1'b0,
          first_gap,
          $urandom_range(
              0, 3 - first_gap
          ),
          1'b0,
          $urandom_range(
              0, 6)
      ));
      push_idle($urandom_range(0, 2));
    end
  endfunction

  // Beats paced by the wire: each beat at a random cycle up to the latest
  // one the rx timing allows, most at the latest, and first beats at the
  // floor of a running wire-time start. Every other frame carries two tags
  // and IPv4 options, so its headers end in the second beat.
  bit paced = 1'b0;

  function automatic void seq_paced();
    real start;
    paced = 1'b1;
    start = real'(stim.size());
    for (int i = 0; i < 800; i++) begin
      hdr_t   h;
      frame_t f;
      int     len;
      int     beats;
      int     first;
      int     prev;
      int     pick;
      h = random_hdr();
      if (i % 2 == 0) begin
        h             = ip_hdr(($urandom_range(0, 1) == 0) ? 8'd6 : 8'd17);
        h.tags        = 2'd2;
        h.ihl         = 4'($urandom_range(10, 15));
        h.more_frags  = 1'b0;
        h.frag_offset = '0;
      end
      pick = $urandom_range(0, 9);
      len  = (pick < 3) ? $urandom_range(60, 70)
           : (pick < 7) ? $urandom_range(92, 160) : $urandom_range(161, 700);
      f = build_frame(h, len);
      beats = (len + BEAT_BYTES - 1) / BEAT_BYTES;
      while (stim.size() < int'($floor(start))) begin
        push_idle(1);
      end
      first = stim.size();
      prev  = first;
      push_beat(f, 0);
      for (int b = 1; b < beats; b++) begin
        int bytes;
        int latest;
        int at;
        bytes  = (BEAT_BYTES * (b + 1) < len) ? BEAT_BYTES * (b + 1) : len;
        latest = first + int'($ceil(real'(bytes - BEAT_BYTES) * WIRE_CYCLES_PER_BYTE));
        if (latest < prev + 1) begin
          latest = prev + 1;
        end
        at = ($urandom_range(0, 2) != 0) ? latest : $urandom_range(prev + 1, latest);
        while (stim.size() < at) begin
          push_idle(1);
        end
        push_beat(f, b);
        prev = at;
      end
      start += real'(len + 24) * WIRE_CYCLES_PER_BYTE;
      if ($urandom_range(0, 9) == 0) begin
        start += real'($urandom_range(1, 20));
      end
    end
  endfunction

  function automatic void seq_random(input int frames);
    for (int i = 0; i < frames; i++) begin
      int choice;
      int len;
      int at;
      choice = $urandom_range(0, 99);
      if (choice < 3) begin
        len = $urandom_range(1, 59);
      end else if (choice < 5) begin
        len = $urandom_range(9000, 12000);
      end else if (choice < 50) begin
        len = $urandom_range(60, 70);
      end else begin
        len = pick_len();
      end
      stim_enable = ($urandom_range(0, 19) != 0);
      at = push_frame(
          build_frame(
              random_hdr(), len
          ),
          ($urandom_range(
              0, 19
          ) == 0),
          ($urandom_range(
              0, 9
          ) == 0) ? $urandom_range(
              1, 2
          ) : 0,
          ($urandom_range(
              0, 9
          ) == 0) ? 1 : 0,
          1'b1,
          ($urandom_range(
              0, 9) == 0) ? 4 : -1
      );
      if ($urandom_range(0, 99) == 0) begin
        overlay_reset(at + $urandom_range(0, 3), $urandom_range(1, 3));
      end
      if ($urandom_range(0, 1) == 0) begin
        push_idle($urandom_range(0, 3));
      end
    end
    stim_enable = 1'b1;
  endfunction

  // ===========================================================================
  // IPv6 and VXLAN frames
  // ===========================================================================
  function automatic void add_bytes(ref frame_t f, input int count);
    for (int i = 0; i < count; i++) begin
      f.push_back(8'($urandom()));
    end
  endfunction

  function automatic void add_eth(ref frame_t f, input int tags, input logic [15:0] eth_type);
    push_be(f, 64'(rand48()), 6);
    push_be(f, 64'(rand48()), 6);
    for (int t = 0; t < tags; t++) begin
      push_be(f, 64'(rand_tpid()), 2);
      push_be(f, 64'($urandom()), 2);
    end
    push_be(f, 64'(eth_type), 2);
  endfunction

  function automatic void add_ipv4(ref frame_t f, input int ihl, input logic [7:0] proto);
    f.push_back({4'd4, 4'(ihl)});
    f.push_back(8'($urandom()));
    push_be(f, 64'($urandom()), 2);
    push_be(f, 64'($urandom()), 2);
    f.push_back(($urandom_range(0, 7) == 0) ? 8'($urandom()) : 8'h40);
    f.push_back(8'h00);
    f.push_back(8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : $urandom()));
    f.push_back(proto);
    add_bytes(f, 4 * ihl - 10);
  endfunction

  function automatic void add_ipv6(ref frame_t f, input logic [7:0] next_header,
                                   input logic [3:0] version = 4'd6);
    f.push_back({version, 4'($urandom())});
    add_bytes(f, 5);
    f.push_back(next_header);
    f.push_back(8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : $urandom()));
    add_bytes(f, 32);
  endfunction

  // extension header of the kind of next header code, size_units of its length byte
  function automatic void add_extension(ref frame_t f, input int code,
                                        input logic [7:0] next_header, input int size_units);
    f.push_back(next_header);
    if (code == 44) begin
      f.push_back(8'h00);
      if ($urandom_range(0, 3) == 0) begin
        push_be(f, 64'($urandom()), 2);
      end else begin
        push_be(f, 64'($urandom_range(0, 1)), 2);
      end
      add_bytes(f, 4);
    end else if (code == 51) begin
      f.push_back(8'(size_units));
      add_bytes(f, 4 * size_units + 6);
    end else begin
      f.push_back(8'(size_units));
      add_bytes(f, 8 * size_units + 6);
    end
  endfunction

  function automatic void add_l4(ref frame_t f, input logic [7:0] proto,
                                 input logic [15:0] dst_port = 16'($urandom()));
    if (proto == 8'd6) begin
      push_be(f, 64'($urandom()), 2);
      push_be(f, 64'(dst_port), 2);
      add_bytes(f, 16);
    end else if (proto == 8'd17) begin
      push_be(f, 64'($urandom()), 2);
      push_be(f, 64'(dst_port), 2);
      add_bytes(f, 4);
    end else if (proto == 8'd58 || proto == 8'd1) begin
      add_bytes(f, 4);
    end
  endfunction

  function automatic void add_vxlan(ref frame_t f, input bit i_flag);
    f.push_back(i_flag ? 8'h08 : 8'h00);
    add_bytes(f, 3);
    push_be(f, 64'($urandom()), 3);
    f.push_back(8'h00);
  endfunction

  // IPv6 with up to extensions extension headers, then an upper layer
  function automatic void add_ipv6_chain(ref frame_t f, input int extensions);
    int         codes [5] = '{0, 43, 60, 44, 51};
    logic [7:0] uppers[6] = '{8'd6, 8'd17, 8'd58, 8'd59, 8'd50, 8'd6};
    logic [7:0] upper;
    int         chain [$];
    logic [7:0] next;
    for (int i = 0; i < extensions; i++) begin
      chain.push_back(codes[$urandom_range(0, 4)]);
    end
    upper = uppers[$urandom_range(0, 5)];
    next  = (chain.size() > 0) ? 8'(chain[0]) : upper;
    add_ipv6(f, next, ($urandom_range(0, 19) == 0) ? 4'($urandom()) : 4'd6);
    for (int i = 0; i < chain.size(); i++) begin
      next = (i + 1 < chain.size()) ? 8'(chain[i+1]) : upper;
      add_extension(f, chain[i], next, $urandom_range(0, 2));
    end
    add_l4(f, upper);
  endfunction

  // cut or pad a frame to its headers plus extra bytes, at least 60
  function automatic void fit(ref frame_t f, input int extra);
    int want;
    want = f.size() + extra;
    if (want < int'(FRAME_MIN_BYTES)) want = FRAME_MIN_BYTES;
    while (f.size() < want) f.push_back(8'($urandom()));
    while (f.size() > want) void'(f.pop_back());
  endfunction

  function automatic int pick_extra();
    int choice;
    choice = $urandom_range(0, 9);
    if (choice < 2) return -$urandom_range(1, 24);
    if (choice < 4) return 0;
    if (choice < 8) return $urandom_range(1, 200);
    return $urandom_range(200, 1500);
  endfunction

  function automatic void load_v6_graph();
    graph[0]         = v6_graph();
    graph[1]         = graph[0];
    copy_is_reset[0] = 1'b0;
    copy_is_reset[1] = 1'b0;
  endfunction

  // frames in the given pacing: 0 back to back, 1 at the latest beat times
  function automatic void push_paced(input frame_t f, input int pacing);
    if (pacing == 0) begin
      void'(push_frame(f));
    end else begin
      int beats;
      int first;
      int prev;
      beats = (f.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      first = stim.size();
      prev  = first;
      push_beat(f, 0);
      for (int b = 1; b < beats; b++) begin
        int bytes;
        int latest;
        bytes  = (BEAT_BYTES * (b + 1) < f.size()) ? BEAT_BYTES * (b + 1) : f.size();
        latest = first + int'($ceil(real'(bytes - BEAT_BYTES) * WIRE_CYCLES_PER_BYTE));
        if (latest < prev + 1) latest = prev + 1;
        while (stim.size() < latest) push_idle(1);
        push_beat(f, b);
        prev = latest;
      end
    end
  endfunction

  function automatic void seq_ipv6();
    load_v6_graph();
    for (int i = 0; i < 1500; i++) begin
      frame_t f;
      int     tags;
      tags = $urandom_range(0, 2);
      if ($urandom_range(0, 4) == 0) begin
        add_eth(f, tags, 16'h0800);
        add_ipv4(f, $urandom_range(5, 15), ($urandom_range(0, 1) == 0) ? 8'd6 : 8'd17);
        add_l4(f, 8'd6);
      end else begin
        add_eth(f, tags, 16'h86DD);
        add_ipv6_chain(f, $urandom_range(0, 2));
      end
      fit(f, pick_extra());
      push_paced(f, $urandom_range(0, 1));
      push_idle($urandom_range(0, 3));
    end
  endfunction

  function automatic void seq_vxlan();
    load_v6_graph();
    for (int i = 0; i < 1500; i++) begin
      frame_t f;
      add_eth(f, $urandom_range(0, 2), 16'h0800);
      if ($urandom_range(0, 1) == 0) begin
        void'(f.pop_back());
        void'(f.pop_back());
        push_be(f, 64'h0800, 2);
        add_ipv4(f, $urandom_range(5, 15), 8'd17);
      end else begin
        void'(f.pop_back());
        void'(f.pop_back());
        push_be(f, 64'h86DD, 2);
        if ($urandom_range(0, 2) == 0) begin
          add_ipv6(f, 8'd60);
          add_extension(f, 60, 8'd17, $urandom_range(0, 1));
        end else begin
          add_ipv6(f, 8'd17);
        end
      end
      add_l4(f, 8'd17, ($urandom_range(0, 7) == 0) ? 16'($urandom()) : 16'd4789);
      add_vxlan(f, $urandom_range(0, 7) != 0);
      if ($urandom_range(0, 1) == 0) begin
        add_eth(f, $urandom_range(0, 2), 16'h0800);
        add_ipv4(f, $urandom_range(5, 8), ($urandom_range(0, 1) == 0) ? 8'd6 : 8'd1);
        add_l4(f, 8'd6);
      end else begin
        add_eth(f, $urandom_range(0, 2), 16'h86DD);
        add_ipv6_chain(f, $urandom_range(0, 1));
      end
      fit(f, pick_extra());
      push_paced(f, $urandom_range(0, 1));
      push_idle($urandom_range(0, 3));
    end
  endfunction

  // the longest frame that must parse in full, paced and back to back
  function automatic void seq_worst_frame();
    load_v6_graph();
    for (int i = 0; i < 200; i++) begin
      frame_t f;
      add_eth(f, 1 + $urandom_range(0, 1), 16'h86DD);
      add_ipv6(f, 8'd17);
      add_l4(f, 8'd17, 16'd4789);
      add_vxlan(f, 1'b1);
      add_eth(f, 1 + $urandom_range(0, 1), 16'h86DD);
      add_ipv6(f, 8'd60);
      add_extension(f, 60, ($urandom_range(0, 1) == 0) ? 8'd6 : 8'd17, 0);
      add_l4(f, 8'd6);
      fit(f, $urandom_range(0, 300));
      push_paced(f, i % 2);
    end
  endfunction

  // chains that need an eleventh stage, headers past the window, cut
  // headers and wrong versions
  function automatic void seq_parse_limits();
    load_v6_graph();
    for (int i = 0; i < 400; i++) begin
      frame_t f;
      int     choice;
      choice = i % 4;
      add_eth(f, $urandom_range(0, 2), 16'h86DD);
      if (choice == 0) begin
        // up to nine extension headers, most parses incomplete
        add_ipv6_chain(f, $urandom_range(6, 9));
        fit(f, $urandom_range(0, 100));
      end else if (choice == 1) begin
        // a hop-by-hop header ending past the window, frame ending before
        // or after the header end, inside the first five beats
        add_ipv6(f, 8'd0);
        add_extension(f, 0, 8'd6, $urandom_range(15, 40));
        fit(f, -$urandom_range(0, 250));
        if (f.size() > 5 * int'(BEAT_BYTES)) begin
          fit(f, $urandom_range(100, 5 * BEAT_BYTES) - f.size());
        end
      end else if (choice == 2) begin
        // headers cut at every length near their end
        add_ipv6_chain(f, $urandom_range(0, 2));
        fit(f, -$urandom_range(0, 60));
      end else begin
        void'(f.pop_back());
        void'(f.pop_back());
        if ($urandom_range(0, 1) == 0) begin
          push_be(f, 64'h0800, 2);
          f.push_back({4'($urandom()), 4'($urandom())});
        end else begin
          push_be(f, 64'h86DD, 2);
          f.push_back({4'($urandom()), 4'($urandom())});
        end
        fit(f, $urandom_range(60, 200));
      end
      push_paced(f, $urandom_range(0, 1));
      push_idle($urandom_range(0, 2));
    end
  endfunction

  // a header past the window and past the end of a frame longer than five
  // beats, incomplete whatever the frame length
  function automatic void seq_past_window_long();
    load_v6_graph();
    for (int i = 0; i < 20; i++) begin
      frame_t f;
      add_eth(f, 0, 16'h86DD);
      add_ipv6(f, 8'd0);
      add_extension(f, 0, 8'd6, 200);
      fit(f, -$urandom_range(100, 1000));
      push_paced(f, i % 2);
      push_idle(2);
    end
  endfunction

  // one-beat frames on every cycle, each bound to a random graph copy
  function automatic void seq_copies();
    graph[0]         = reset_graph();
    graph[1]         = v6_graph();
    copy_is_reset[0] = 1'b1;
    copy_is_reset[1] = 1'b0;
    for (int i = 0; i < 2000; i++) begin
      frame_t f;
      stim_copy = 1'($urandom());
      if ($urandom_range(0, 1) == 0) begin
        add_eth(f, $urandom_range(0, 1), 16'h86DD);
        add_ipv6(f, 8'd17);
        add_l4(f, 8'd17);
      end else begin
        add_eth(f, $urandom_range(0, 1), 16'h0800);
        add_ipv4(f, 5, 8'd17);
        add_l4(f, 8'd17);
      end
      fit(f, ($urandom_range(0, 3) == 0) ? $urandom_range(0, 200) : 0);
      if (f.size() > 64 && $urandom_range(0, 1) == 0) fit(f, 64 - f.size());
      void'(push_frame(f));
      if ($urandom_range(0, 9) == 0) push_idle($urandom_range(1, 12));
    end
    stim_copy = 1'b0;
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================
  string test_name;
  int    seed;
  int    stim_end;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    checks        = 0;
    errors        = 0;
    cycle         = 0;
    d_max_key_lat = 0;
    model_flush();
    reference_agree = 0;
    graph[0] = reset_graph();
    graph[1] = reset_graph();
    for (int i = 0; i < 5; i++) begin
      m_drops[i] = 0;
      d_drops[i] = 0;
    end

    // reset, then a frame that resynchronizes the port
    push_reset(4);
    push_idle(2);
    void'(push_frame(raw_frame(64)));
    push_idle(1);

    if (test_name == "parse_basic") begin
      seq_parse_basic();
    end else if (test_name == "vlan") begin
      seq_vlan();
    end else if (test_name == "ip_options") begin
      seq_ip_options();
    end else if (test_name == "fragments") begin
      seq_fragments();
    end else if (test_name == "truncated") begin
      seq_truncated();
    end else if (test_name == "runt_limits") begin
      seq_runt_limits();
    end else if (test_name == "mac_error") begin
      seq_mac_error();
    end else if (test_name == "oversize") begin
      seq_oversize();
    end else if (test_name == "not_ready") begin
      seq_not_ready();
    end else if (test_name == "reset_mid_frame") begin
      seq_reset_mid_frame();
    end else if (test_name == "back_to_back") begin
      seq_back_to_back();
    end else if (test_name == "gaps") begin
      seq_gaps();
    end else if (test_name == "ipv6") begin
      seq_ipv6();
    end else if (test_name == "vxlan") begin
      seq_vxlan();
    end else if (test_name == "worst_frame") begin
      seq_worst_frame();
    end else if (test_name == "parse_limits") begin
      seq_parse_limits();
    end else if (test_name == "past_window_long") begin
      seq_past_window_long();
    end else if (test_name == "copies") begin
      seq_copies();
    end else if (test_name.substr(0, 4) == "paced") begin
      seq_paced();
    end else if (test_name.substr(0, 5) == "random") begin
      seq_random(3000);
    end else begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $fatal(1);
    end
    push_idle(DRAIN_CYCLES);
    stim_end = stim.size();
    $display("test %s seed %0d: %0d cycles of stimulus", test_name, seed, stim_end);
  end

  // Outputs of a cycle are checked at its falling edge, then the inputs of
  // the same cycle are driven for the next rising edge.
  always @(negedge clk) begin
    cycle_t item;
    if (stim.size() == 0) begin
      item       = idle_cycle();
      item.rst_n = 1'b0;
    end else if (cycle < stim.size()) begin
      item = stim[cycle];
    end else begin
      item = idle_cycle();
    end
    if (cycle > 0) begin
      check_outputs();
    end
    rst_n    <= item.rst_n;
    enable   <= item.enable;
    rx_valid <= item.valid;
    rx_data  <= item.data;
    rx_keep  <= item.keep;
    rx_last  <= item.last;
    rx_user  <= item.user;
    graph_copy <= item.copy;
    model_cycle(cycle, item);
    cycle++;

    if (stim.size() != 0 && cycle >= stim_end) begin
      finish_test();
    end
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  task automatic finish_test();
    check(key_expect.size() == 0, $sformatf("%0d keys never came", key_expect.size()));
    check(d_frames == m_frames, $sformatf("frames in %0d, model %0d", d_frames, m_frames));
    check(d_bytes == m_bytes, $sformatf("bytes in %0d, model %0d", d_bytes, m_bytes));
    for (int i = 1; i < 5; i++) begin
      check(d_drops[i] == m_drops[i], $sformatf(
            "drops of reason %0d: %0d, model %0d", i, d_drops[i], m_drops[i]));
    end
    check(e_keys == e_written, $sformatf("%0d keys for %0d frames written", e_keys, e_written));
    if (want_frames >= 0) begin
      check(int'(d_frames) == want_frames, $sformatf(
            "frames in %0d, sequence expects %0d", d_frames, want_frames));
      check(int'(d_keys) == want_keys, $sformatf("keys %0d, sequence expects %0d", d_keys, want_keys
            ));
      for (int i = 1; i < 5; i++) begin
        check(int'(d_drops[i]) == want_drops[i], $sformatf(
              "drops of reason %0d: %0d, sequence expects %0d", i, d_drops[i], want_drops[i]));
      end
    end
    // every frame is an ingress drop or goes on to be classified
    check(
        e_frames == e_drops + e_written - e_marked, $sformatf(
        "frames in %0d, drops %0d, written %0d, marked %0d", e_frames, e_drops, e_written, e_marked
        ));
    $display("frames %0d (runt %0d, mac error %0d, oversize %0d, not ready %0d)", d_frames,
             d_drops[1], d_drops[2], d_drops[3], d_drops[4]);
    $display("keys %0d, marked %0d, longest key latency %0d", d_keys, d_marked, d_max_key_lat);
    $display("reset-graph keys checked against both references: %0d", reference_agree);
    $display("keys with tunnel %0d, incomplete %0d, malformed %0d, IPv6 %0d", key_tunnel,
             key_incomplete, key_malformed, key_ipv6);
    if (test_name == "vxlan" || test_name == "worst_frame") begin
      check(key_tunnel > d_keys / 2, "tunneled keys");
    end
    if (test_name == "worst_frame") begin
      check(key_incomplete == 0 && key_malformed == 0, "worst frames parsed in full");
    end
    if (test_name == "parse_limits") begin
      check(key_incomplete > 0 && key_malformed > 0, "incomplete and malformed keys");
    end
    if (test_name == "past_window_long") begin
      check(key_incomplete == d_keys && key_malformed == 0, $sformatf(
            "incomplete keys %0d of %0d, malformed %0d", key_incomplete, d_keys, key_malformed));
    end
    if (test_name == "ipv6" || test_name == "copies") begin
      check(key_ipv6 > d_keys / 5 && key_malformed > 0, "IPv6 and malformed keys");
    end
    report_verdict(checks, errors);
  endtask

endmodule
