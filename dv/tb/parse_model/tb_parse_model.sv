// =============================================================================
// tb_parse_model.sv : model parser and editor against scapy
// =============================================================================

`timescale 1ns / 1ps

module tb_parse_model;

  import inv_pkg::*;
  import inv_model_pkg::*;

  localparam int unsigned RELEASE1_FRAMES = 20000;

  int unsigned checks;
  int unsigned errors;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR: %s", msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // ===========================================================================
  // Case files
  // ===========================================================================

  function automatic string folder_of(string path);
    for (int index = path.len() - 1; index >= 0; index--) begin
      if (path[index] == "/") return path.substr(0, index);
    end
    return "./";
  endfunction

  function automatic int hex_digit(input byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  function automatic byte_q_t hex_bytes_of(input string text);
    byte_q_t data;
    for (int idx = 0; idx + 1 < text.len(); idx += 2) begin
      data.push_back(8'(hex_digit(text[idx]) * 16 + hex_digit(text[idx+1])));
    end
    return data;
  endfunction

  // a hex number of up to 512 bits, most significant digit first
  function automatic bit [511:0] hex_value(input string text);
    bit [511:0] value;
    value = '0;
    for (int idx = 0; idx < text.len(); idx++) value = (value << 4) | 512'(hex_digit(text[idx]));
    return value;
  endfunction

  function automatic int open_cases(input string name);
    string path;
    int handle;
    path   = {folder_of(`__FILE__), "../../tests/cases/", name};
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot open %s", path);
    end
    return handle;
  endfunction

  // field by field difference of two keys
  function automatic string key_difference(input inv_key_t seen, input inv_key_t want);
    string text;
    text = "";
    for (int unsigned field = 0; field <= 15; field++) begin
      int unsigned msb;
      int unsigned lsb;
      bit [127:0] seen_value;
      bit [127:0] want_value;
      msb = int'(field_span(field) >> 9);
      lsb = int'(field_span(field) & 18'h1FF);
      seen_value = '0;
      want_value = '0;
      for (int unsigned bit_idx = lsb; bit_idx <= msb; bit_idx++) begin
        seen_value[bit_idx-lsb] = seen[bit_idx];
        want_value[bit_idx-lsb] = want[bit_idx];
      end
      if (seen_value != want_value) begin
        text = {text, $sformatf(" field %0d model %0h scapy %0h;", field, seen_value, want_value)};
      end
    end
    return text;
  endfunction

  // ===========================================================================
  // Parse cases from scapy
  // ===========================================================================

  task automatic run_keys();
    int handle;
    int count;
    inv_graph graphs[string];
    graphs["reset"] = reset_graph();
    graphs["ipv6"] = ipv6_vxlan_graph();
    handle = open_cases("parse_keys.txt");
    count = 0;
    while (!$feof(
        handle
    )) begin
      string line;
      string name;
      string graph;
      string frame_hex;
      string key_hex;
      int port;
      int tags;
      int ip_kind;
      int ip_offset;
      int l4_kind;
      int l4_offset;
      int stage;
      byte_q_t data;
      inv_key_t want;
      inv_parse_t parsed;
      int seen_ip_kind;
      int seen_l4_kind;
      if ($fgets(line, handle) == 0) break;
      if (line.len() < 5 || line.substr(0, 4) != "case ") continue;
      if ($sscanf(
              line,
              "case %s %s %d %s %s %d %d %d %d %d %d",
              name,
              graph,
              port,
              frame_hex,
              key_hex,
              tags,
              ip_kind,
              ip_offset,
              l4_kind,
              l4_offset,
              stage
          ) != 11 || !graphs.exists(
              graph
          )) begin
        fail($sformatf("unreadable case line: %s", line));
        continue;
      end
      data   = hex_bytes_of(frame_hex);
      want   = inv_key_t'(hex_value(key_hex));
      parsed = parse_frame_graph(data, port, graphs[graph]);
      count++;

      check(parsed.key == want, $sformatf(
            "%s (%s graph): key differs:%s", name, graph, key_difference(parsed.key, want)));
      check(parsed.tags == tags, $sformatf("%s: outer tags %0d, scapy %0d", name, parsed.tags, tags
            ));
      seen_ip_kind = parsed.ipv4 ? 4 : parsed.ipv6 ? 6 : 0;
      check(seen_ip_kind == ip_kind && (ip_kind == 0 || parsed.l3_offset == ip_offset), $sformatf(
            "%s: IP header IPv%0d at %0d, scapy IPv%0d at %0d",
            name,
            seen_ip_kind,
            parsed.l3_offset,
            ip_kind,
            ip_offset
            ));
      seen_l4_kind = parsed.icmp ? 2 : (parsed.key.l4_src != 0 || parsed.key.l4_dst != 0 ||
                                        parsed.l4_ports) ? 1 : 0;
      if (l4_kind == 0) begin
        check(!parsed.icmp && !parsed.l4_ports, $sformatf("%s: L4 header found, scapy none", name));
      end else begin
        check((parsed.icmp == (l4_kind == 2)) && parsed.l4_offset == l4_offset, $sformatf(
              "%s: L4 kind %0d at %0d, scapy %0d at %0d",
              name,
              seen_l4_kind,
              parsed.l4_offset,
              l4_kind,
              l4_offset
              ));
      end
      check(parsed.end_stage == stage, $sformatf(
            "%s: parse ends in stage %0d, scapy %0d", name, parsed.end_stage, stage));
    end
    $fclose(handle);
    check(count >= 200, $sformatf("%0d parse cases read", count));
    $display("parse cases: %0d", count);
  endtask

  // ===========================================================================
  // Release 1.0 parser, written out from its specification
  // ===========================================================================

  // Ethernet with up to two tags of TPID 0x8100 or 0x88A8, IPv4 with
  // options and fragments, TCP, UDP and ICMP, for frames of 60 bytes or more
  function automatic inv_key_t release1_key(input byte_q_t data, input int unsigned port);
    inv_key_t key;
    bit [15:0] ether_type;
    int offset;
    int length;
    int header_bytes;
    int l4;
    int need;
    int tags;
    bit [7:0] proto;
    key = '0;
    key.in_port = 16'(port);
    length = data.size();
    key.eth_dst = get48(data, 0);
    key.eth_src = get48(data, 6);
    ether_type = get16(data, 12);
    offset = 14;
    tags = 0;
    while ((ether_type == 16'h8100 || ether_type == 16'h88A8) && tags < 2) begin
      if (tags == 0) begin
        key.vlan_pcp = data[offset][7:5];
        key.vlan_id = {data[offset][3:0], data[offset+1]};
        key.flags.vlan_tagged = 1'b1;
      end
      ether_type = get16(data, offset + 2);
      offset += 4;
      tags++;
    end
    key.eth_type = ether_type;
    if (ether_type != 16'h0800) return key;

    header_bytes = 4 * int'(data[offset][3:0]);
    if (data[offset][7:4] != 4'd4 || header_bytes < 20 || offset + header_bytes > length) begin
      key.flags.header_malformed = 1'b1;
      return key;
    end
    key.ip_tos = data[offset+1][7:2];
    proto = data[offset+9];
    key.ip_proto = proto;
    key.ip_src = {80'h0, 16'hFFFF, get32(data, offset + 12)};
    key.ip_dst = {80'h0, 16'hFFFF, get32(data, offset + 16)};
    key.flags.ip_fragment = data[offset+6][5] || ({data[offset+6][4:0], data[offset+7]} != 0);
    if ({data[offset+6][4:0], data[offset+7]} != 0) return key;

    l4   = offset + header_bytes;
    need = (proto == 8'd6) ? 20 : (proto == 8'd17) ? 8 : (proto == 8'd1) ? 4 : 0;
    if (need == 0) return key;
    if (l4 + need > length) begin
      key.flags.header_malformed = 1'b1;
      return key;
    end
    if (proto == 8'd1) begin
      key.l4_src = {8'h00, data[l4]};
      key.l4_dst = {8'h00, data[l4+1]};
    end else begin
      key.l4_src = get16(data, l4);
      key.l4_dst = get16(data, l4 + 2);
    end
    return key;
  endfunction

  // a release 1.0 frame, sometimes broken in one header byte or cut short
  function automatic byte_q_t release1_frame(inv_stimulus stimulus);
    inv_frame_spec_t spec;
    byte_q_t data;
    inv_rng rng;
    rng = stimulus.rng;
    spec = stimulus.random_flow(60);
    spec.proto = (rng.below(4) == 0) ? PROTO_ICMP : (rng.below(8) == 0) ? 8'd47 : spec.proto;
    spec.ip_options = 4 * int'(rng.below(11));
    if (rng.chance(10)) spec.ipv4 = 1'b0;
    if (!spec.ipv4) spec.ether_type = rng.chance(50) ? 16'h86DD : 16'(rng.next());
    if (rng.chance(15)) begin
      spec.more_fragments = rng.chance(50);
      spec.frag_offset = rng.chance(50) ? 13'd0 : 13'(rng.range(1, 8000));
    end
    spec.udp_zero_check = rng.chance(10);
    spec.length = int'(rng.range(60, 200));
    spec.payload_seed = rng.next();
    data = build_frame(spec);

    // one header byte broken: EtherType, TPID, version and IHL, fragment
    // word or protocol
    if (rng.chance(25)) begin
      int positions[$];
      int at;
      int ip;
      ip = 14 + 4 * spec.tags;
      positions = '{12, 13, 16, 17, ip - 2, ip, ip + 6, ip + 7, ip + 9};
      at = positions[rng.below(positions.size())];
      if (at < data.size()) begin
        case (rng.below(
            4
        ))
          0: data[at] = 8'(rng.next());
          1: data[at] = 8'h81;
          2: data[at] = {4'd4, 4'(rng.next())};
          default: data[at] = data[at] ^ 8'(1 << rng.below(8));
        endcase
      end
    end

    // cut short, never below the minimum frame
    if (rng.chance(20)) begin
      int keep;
      keep = int'(rng.range(60, data.size()));
      while (data.size() > keep) void'(data.pop_back());
    end
    return data;
  endfunction

  task automatic run_release1();
    inv_stimulus stimulus;
    inv_graph ipv6_graph;
    int unsigned same_on_ipv6;
    stimulus = new(stream_seed(32'h0A11_0001));
    ipv6_graph = ipv6_vxlan_graph();
    same_on_ipv6 = 0;
    for (int unsigned frame = 0; frame < RELEASE1_FRAMES; frame++) begin
      byte_q_t data;
      int unsigned port;
      inv_key_t want;
      inv_parse_t parsed;
      data   = release1_frame(stimulus);
      port   = stimulus.rng.below(2);
      want   = release1_key(data, port);
      parsed = parse_frame(data, port);
      check(parsed.key == want, $sformatf(
            "frame %0d %s: reset graph key differs from release 1.0:%s",
            frame,
            hex_bytes(
                data, 0, 64
            ),
            key_difference(
                parsed.key, want
            )
            ));
      check(parsed.end_stage <= 4, $sformatf(
            "frame %0d: the reset graph parse ends in stage %0d", frame, parsed.end_stage));

      // the IPv6 and VXLAN graph keeps every IPv4 frame that is not VXLAN
      if (want.eth_type == ETYPE_IPV4 && !(want.ip_proto == PROTO_UDP &&
                                          want.l4_dst == PORT_VXLAN)) begin
        inv_parse_t wide;
        wide = parse_frame_graph(data, port, ipv6_graph);
        check(wide.key == want, $sformatf(
              "frame %0d: IPv6 graph key differs on IPv4:%s", frame, key_difference(wide.key, want)
              ));
        same_on_ipv6++;
      end
    end
    $display("release 1.0 frames: %0d, %0d also under the IPv6 and VXLAN graph", RELEASE1_FRAMES,
             same_on_ipv6);
  endtask

  // ===========================================================================
  // nic rewrite cases from scapy
  // ===========================================================================

  task automatic run_rewrite();
    int handle;
    int count;
    inv_graph graph;
    inv_port_cfg_t cfg;
    int unsigned outcomes[string];
    graph = ipv6_vxlan_graph();
    cfg = '{miss_to_queue: 1'b1, miss_queue: '0};
    handle = open_cases("nic_rewrite.txt");
    count = 0;
    while (!$feof(
        handle
    )) begin
      string line;
      string name;
      string frame_hex;
      string action_hex;
      string outcome;
      string expect_hex;
      byte_q_t data;
      inv_parse_t parsed;
      inv_rule rule;
      inv_outcome result;
      string fate;
      string why;
      if ($fgets(line, handle) == 0) break;
      if (line.len() < 5 || line.substr(0, 4) != "case ") continue;
      if ($sscanf(
              line, "case %s %s %s %s %s", name, frame_hex, action_hex, outcome, expect_hex
          ) != 5) begin
        fail($sformatf("unreadable case line: %s", line));
        continue;
      end
      data = hex_bytes_of(frame_hex);
      rule = new();
      rule.rule_id = RULE_ID_W'(count + 1);
      rule.action = inv_action_t'(hex_value(action_hex));
      parsed = parse_frame_graph(data, 0, graph);
      result = frame_outcome(data, parsed, rule, cfg);
      count++;
      if (!outcomes.exists(outcome)) outcomes[outcome] = 0;
      outcomes[outcome]++;

      case (result.fate)
        FATE_FORWARD: fate = "forward";
        FATE_TO_HOST: fate = "to_host";
        FATE_DROP_TTL: fate = "ttl";
        FATE_DROP_ACTION: fate = "drop";
        FATE_EDIT_HOST:
        fate = (result.reason == EXC_TUNNEL_EDIT) ? "tunnel_edit" :
            (result.reason == EXC_REACH) ? "reach" : "edit_host with another reason";
        default: fate = result.fate.name();
      endcase
      check(fate == outcome, $sformatf("%s: model outcome %s, scapy %s", name, fate, outcome));
      if (fate != outcome) continue;
      if (outcome == "forward" || outcome == "to_host") begin
        byte_q_t want;
        int at;
        want = hex_bytes_of(expect_hex);
        at   = first_difference(result.data, want);
        check(at < 0, $sformatf(
              "%s: edited frame differs at byte %0d, model %s scapy %s",
              name,
              at,
              hex_bytes(
                  result.data, (at < 4) ? 0 : at - 4, 12
              ),
              hex_bytes(
                  want, (at < 4) ? 0 : at - 4, 12
              )
              ));
        check(checksums_ok_graph(want, graph, why), $sformatf(
              "%s: scapy's frame fails the model's checksum check (%s)", name, why));
        check(
            result.record == (outcome == "to_host") &&
              (outcome != "to_host" || result.reason == EXC_TO_HOST),
            $sformatf("%s: record %0d reason %0d", name, result.record, result.reason));
      end else begin
        check(result.record && !result.forwards(), $sformatf(
              "%s: %s raises no record or is delivered", name, outcome));
      end
      check(checksums_ok_graph(data, graph, why), $sformatf(
            "%s: input frame fails the model's checksum check (%s)", name, why));
    end
    $fclose(handle);
    check(count >= 60, $sformatf("%0d rewrite cases read", count));
    foreach (outcomes[kind]) $display("rewrite outcome %s: %0d cases", kind, outcomes[kind]);
    check(outcomes.exists("tunnel_edit") && outcomes.exists("reach") && outcomes.exists("ttl"
          ) && outcomes.exists("forward"), "rewrite cases lack an outcome kind");
  endtask

  // ===========================================================================
  // Graph registers and specification examples
  // ===========================================================================

  task automatic run_graph_regs();
    inv_graph wanted;
    inv_graph shadow;
    inv_reg_writes_t writes;
    string faults[$];
    bit mapped;
    inv_exc_meta_t meta;
    inv_frame_spec_t spec;
    inv_parse_t parsed;
    inv_rng rng;

    // driver writes from the reset graph to the IPv6 and VXLAN graph
    wanted = ipv6_vxlan_graph();
    shadow = reset_graph();
    writes = graph_change_writes(shadow, wanted);
    foreach (writes[idx]) begin
      check(graph_apply_write(shadow, writes[idx].offset, writes[idx].value), $sformatf(
            "write to %h is not a graph register", writes[idx].offset));
    end
    check(graph_equal(shadow, wanted), "changed registers do not rebuild the IPv6 and VXLAN graph");
    // states 5 to 9 take two words each, entries 4 to 30 up to four
    check(writes.size() > 10 && writes.size() <= 10 + 27 * 4, $sformatf(
          "%0d registers differ between the two graphs", writes.size()));
    writes = graph_writes(wanted);
    check(writes.size() == 4 + 31 * 2 + 64 * 4, $sformatf("%0d graph registers", writes.size()));
    shadow = empty_graph();
    foreach (writes[idx]) void'(graph_apply_write(shadow, writes[idx].offset, writes[idx].value));
    check(graph_equal(shadow, wanted), "every register does not rebuild the graph");

    // register fields of section 8.7
    check(graph_reg_value(wanted, 12'h290, mapped) == 32'h0001_8100 && mapped, "TPID0");
    check(graph_reg_value(wanted, 12'h294, mapped) == 32'h0001_88A8, "TPID1");
    check(graph_reg_value(wanted, 12'h298, mapped) == 32'h0, "TPID2");
    check(graph_reg_value(wanted, 12'h400, mapped) == 32'h7, "state 0 reads kind L2 only");
    check(graph_reg_value(wanted, 12'h408, mapped) == 32'h0008_0601, $sformatf(
          "STATE1_A %h", graph_reg_value(wanted, 12'h408, mapped)));
    check(graph_reg_value(wanted, 12'h40C, mapped) == 32'h0000_000F, "STATE1_B");
    check(graph_reg_value(wanted, 12'h434, mapped) == 32'h0000_08FF, "STATE6_B");
    check(graph_reg_value(wanted, 12'h430, mapped) == 32'h1100_0000, $sformatf(
          "STATE6_A %h", graph_reg_value(wanted, 12'h430, mapped)));
    check(graph_reg_value(wanted, 12'h800, mapped) == 32'h0800_0000, "TRANS0_VALUE");
    check(graph_reg_value(wanted, 12'h804, mapped) == 32'hFFFF_0000, "TRANS0_MASK");
    check(graph_reg_value(wanted, 12'h808, mapped) == 32'h8000_1F00, "TRANS0_STATE");
    check(graph_reg_value(wanted, 12'h80C, mapped) == 32'h0000_0001, "TRANS0_ACTION");
    check(graph_reg_value(wanted, 12'h800 + 16 * 13 + 8, mapped) == 32'h8000_1E06,
          "TRANS13_STATE shares states 6 and 7");
    check(graph_reg_value(wanted, 12'h800 + 16 * 31 + 8, mapped) == 32'h0, "TRANS31 invalid");
    void'(graph_reg_value(wanted, 12'h288, mapped));
    check(!mapped, "0x288 is no graph register");

    // the model's own key layout and hash against the specification
    checks += spec_self_check(faults);
    foreach (faults[idx]) fail(faults[idx]);

    // record metadata at bits 44:42 down to the length
    rng = new(stream_seed(32'h0E7C_0001));
    for (int trial = 0; trial < 64; trial++) begin
      inv_exc_reason_e reason;
      reason = inv_exc_reason_e'(3'(1 + rng.below(5)));
      meta = '{
          reason: reason,
          port: SRC_W'(rng.below(2)),
          seq: SEQ_W'(rng.next()),
          hit: 1'(rng.next()),
          rule_id: RULE_ID_W'(rng.next()),
          length: LEN_W'(rng.next())
      };
      check(45'(meta) == exc_meta_word(
            reason, meta.port, meta.seq, meta.hit, meta.rule_id, meta.length), $sformatf(
            "record metadata %h differs from the specification's layout", meta));
    end
    check(3'(EXC_TUNNEL_EDIT) == 3'd4 && 3'(EXC_REACH) == 3'd5, "reason codes 4 and 5");

    // release 1.0 deepest read: two tags, 40 bytes of options, TCP to byte 101
    spec = default_spec();
    spec.tags = 2;
    spec.ip_options = 40;
    spec.length = 102;
    parsed = parse_frame(build_frame(spec), 0);
    check(
        parsed.records == 3 && parsed.headers[2].offset + parsed.headers[2].length - 1 == 101 &&
          parsed.key.l4_dst == spec.l4_dst && !parsed.key.flags.header_malformed,
        $sformatf("release 1.0 deepest frame: %0d headers, key %h", parsed.records, parsed.key));
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    string test;
    checks = 0;
    errors = 0;
    if (!$value$plusargs("test=%s", test)) test = "keys";
    case (test)
      "keys":       run_keys();
      "release1":   run_release1();
      "rewrite":    run_rewrite();
      "graph_regs": run_graph_regs();
      default:      fail($sformatf("unknown test %s", test));
    endcase
    if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
