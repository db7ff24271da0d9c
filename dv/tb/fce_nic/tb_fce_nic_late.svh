// =============================================================================
// tb_fce_nic_late.svh : accounting of late store-and-forward frames
// =============================================================================

// =============================================================================
// Frame groups
// =============================================================================
// The frames of a group share one length and one outcome of the model. A
// late frame leaves no trace at the ports, so a group that may be late is
// the only hit group or the only miss group of its phase, and HITS or
// MISSES then gives how many of its frames were classified.
typedef struct {
  string       name;
  int unsigned count;
  int unsigned length;
  inv_outcome  outcome;
  bit          may_late;
  int unsigned classified;
} late_group_t;

// frames ahead of the late frame, each kind hitting its own ternary rule
typedef enum int {
  AHEAD_DROP,
  AHEAD_TTL,
  AHEAD_TUNNEL,
  AHEAD_FORWARD
} ahead_kind_e;

localparam int unsigned LATE_PORT = 1;
localparam int unsigned LATE_KINDS = 4;
localparam int unsigned LATE_RULE_BASE = 11;
localparam int unsigned LATE_SLOT_BASE = 1;
localparam int unsigned LATE_QUEUE_BASE = 20;
localparam int unsigned LATE_MISS_QUEUE = 9;
localparam int unsigned LATE_SHORT = 60;
// outer Ethernet, IPv4, UDP and VXLAN headers and an inner Ethernet header
// without an IP header fill exactly one beat
localparam int unsigned LATE_TUNNEL_LENGTH = 64;
localparam logic [23:0] LATE_VNI = 24'h00_5A5A;
localparam logic [47:0] LATE_MISS_DST = 48'h02_00_00_00_09_99;
localparam int unsigned LATE_AFTER = 4;

// port counters of both ports and the counters of the test's rules
class late_snap;
  logic [31:0]     counts [2][NUM_COUNTERS];
  longint unsigned packets[LATE_KINDS];
  longint unsigned bytes  [LATE_KINDS];
endclass

function automatic logic [47:0] late_dst(ahead_kind_e kind);
  return 48'h02_00_00_00_07_77 + 48'(kind);
endfunction

// =============================================================================
// Stimulus
// =============================================================================
function automatic inv_frame late_ahead_frame(ahead_kind_e kind);
  inv_frame frame;
  if (kind == AHEAD_TUNNEL) begin
    phdr_q_t list;
    int offsets[$];
    list.push_back(l2_hdr(48'h02_00_00_00_07_7A, 48'h02_00_00_00_01_01, 0));
    list.push_back(ip4_hdr(32'h0A00_0101, 32'h0A00_0102));
    list.push_back(l4_hdr(PH_UDP, 16'd50000, VXLAN_PORT));
    list.push_back(vxlan_hdr(LATE_VNI));
    list.push_back(l2_hdr(48'h02_00_00_00_08_01, 48'h02_00_00_00_08_02, 0));
    frame = raw_frame(LATE_PORT, build_hdrs(list, LATE_TUNNEL_LENGTH, offsets));
  end else begin
    inv_frame_spec_t spec;
    spec = default_spec();
    spec.eth_dst = late_dst(kind);
    spec.proto = PROTO_UDP;
    spec.l4_dst = 16'd5000;
    spec.length = LATE_SHORT;
    if (kind == AHEAD_TTL) spec.ttl = 8'd1;
    frame = make_frame(LATE_PORT, spec);
  end
  return frame;
endfunction

// an IPv4/UDP frame that matches no rule
function automatic inv_frame late_miss_frame(int unsigned length);
  inv_frame_spec_t spec;
  spec = default_spec();
  spec.eth_dst = LATE_MISS_DST;
  spec.proto = PROTO_UDP;
  spec.l4_dst = 16'd5001;
  spec.length = int'(length);
  return make_frame(LATE_PORT, spec);
endfunction

// A group of frames with the outcome of the model under the tables and the
// graph of now. Every frame of a group must have the same outcome.
function automatic late_group_t late_group(string name, inv_frame list[$], bit may_late);
  late_group_t group;
  group.name = name;
  group.count = list.size();
  group.length = list[0].data.size();
  group.may_late = may_late;
  group.classified = 0;
  foreach (list[idx]) begin
    inv_parse_t parsed;
    inv_outcome outcome;
    parsed = parse_frame_graph(list[idx].data, list[idx].port, graph_now);
    outcome = frame_outcome(list[idx].data, parsed, model.lookup(parsed.key, model.version),
                            port_cfg[list[idx].port]);
    if (idx == 0) begin
      group.outcome = outcome;
    end else begin
      check(outcome.fate == group.outcome.fate && outcome.rule == group.outcome.rule &&
              list[idx].data.size() == group.length,
            $sformatf("%s: frame %0d has outcome %s, the group %s", name, list[idx].id,
                      outcome.describe(), group.outcome.describe()));
    end
  end
  return group;
endfunction

// one rule for each kind of frame ahead, in its own ternary slot
task automatic late_rules();
  inv_cmd_rec recs[$];
  for (int kind = 0; kind < int'(LATE_KINDS); kind++) begin
    inv_key_t value;
    inv_key_t mask;
    inv_action_t action;
    inv_cmd_rec rec;
    value = '0;
    value.in_port = 16'(LATE_PORT);
    if (kind == AHEAD_TUNNEL) begin
      value.tun_vni = LATE_VNI;
      mask = field_mask(fields('{FLD_IN_PORT, FLD_TUN_VNI}), 0, 0);
    end else begin
      value.eth_dst = late_dst(ahead_kind_e'(kind));
      mask = field_mask(fields('{FLD_IN_PORT, FLD_ETH_DST}), 0, 0);
    end
    action = forward_to(LATE_QUEUE_BASE + kind);
    case (kind)
      AHEAD_DROP: action.kind = ACT_DROP;
      AHEAD_TTL: action.dec_ttl = 1'b1;
      AHEAD_TUNNEL: begin
        action.set_dscp = 1'b1;
        action.dscp = 6'd10;
      end
      default: ;
    endcase
    tcam_write(LATE_SLOT_BASE + kind, value, mask, LATE_RULE_BASE + kind, 100, action, 1'b0, 0,
               rec);
    recs.push_back(rec);
  end
  u_host.wait_all(10000);
  foreach (recs[idx]) begin
    check(recs[idx].done && recs[idx].status == ST_OK, $sformatf(
          "TCAM_WRITE of rule %0d: %s", LATE_RULE_BASE + idx, recs[idx].status.name()));
  end
endtask

// =============================================================================
// Checks
// =============================================================================
task automatic late_take(output late_snap snap);
  snap = new();
  for (int port = 0; port < 2; port++) begin
    logic [31:0] counts[NUM_COUNTERS];
    u_host.read_counters(port, counts);
    snap.counts[port] = counts;
  end
  for (int kind = 0; kind < int'(LATE_KINDS); kind++) begin
    inv_cmd_rec rec;
    stats_read(LATE_RULE_BASE + kind, 1'b0, rec);
    check(rec.done && rec.status == ST_OK, $sformatf(
          "STATS_READ of rule %0d: %s", LATE_RULE_BASE + kind, rec.status.name()));
    snap.packets[kind] = rec.data0;
    snap.bytes[kind] = rec.data1;
  end
endtask

// classified frames of a group that may be late, from the counter growth
// left over by the other groups
function automatic int unsigned late_share(longint grown, int unsigned count);
  if (grown < 0) return 0;
  if (grown > longint'(count)) return count;
  return 32'(grown);
endfunction

// Once the ports are idle, every port counter, the records and tx frames of
// the phase and the rule counters against its groups, then the scoreboard.
task automatic late_settle(input string what, input late_snap opening, ref late_group_t groups[$],
                           input bit tokens_full);
  late_snap closing;
  longint delta[2][NUM_COUNTERS];
  longint want[NUM_COUNTERS];
  longint want_packets[LATE_KINDS];
  longint want_bytes[LATE_KINDS];
  int unsigned tx_seen[2];
  int unsigned rec_seen[2];
  int unsigned reason_seen[8];
  int unsigned reason_want[8];
  longint forwarded;
  longint records;
  longint to_host;
  longint hits_fixed;
  longint misses_fixed;
  int hit_free;
  int miss_free;
  string split;
  longint in_sum;
  longint tx_sum;
  longint rec_sum;

  drain();

  // outputs of the phase, before the scoreboard takes them
  tx_seen[0] = u_tx0.frames.size();
  tx_seen[1] = u_tx1.frames.size();
  rec_seen = '{0, 0};
  foreach (reason_seen[idx]) reason_seen[idx] = 0;
  foreach (u_exc.frames[idx]) begin
    inv_out_frame out;
    int port;
    out  = u_exc.frames[idx];
    port = (out.data.size() > HDR_PORT_BYTE) ? int'(out.data[HDR_PORT_BYTE][1]) : 0;
    rec_seen[port]++;
    if (port == LATE_PORT && out.data.size() > HDR_PORT_BYTE) begin
      reason_seen[out.data[HDR_PORT_BYTE][4:2]]++;
    end
  end

  late_take(closing);
  for (int port = 0; port < 2; port++) begin
    for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
      logic [31:0] grown;
      grown = closing.counts[port][idx] - opening.counts[port][idx];
      delta[port][idx] = longint'(grown);
    end
  end

  // classified frames of the groups that may be late
  hits_fixed = 0;
  misses_fixed = 0;
  hit_free = -1;
  miss_free = -1;
  foreach (groups[idx]) begin
    bit hit;
    hit = (groups[idx].outcome.rule != null);
    if (!groups[idx].may_late) begin
      groups[idx].classified = groups[idx].count;
      if (hit) hits_fixed += groups[idx].count;
      else misses_fixed += groups[idx].count;
    end else if (hit) begin
      check(hit_free < 0, $sformatf("%s: two hit groups may be late", what));
      hit_free = idx;
    end else begin
      check(miss_free < 0, $sformatf("%s: two miss groups may be late", what));
      miss_free = idx;
    end
  end
  if (hit_free >= 0) begin
    groups[hit_free].classified = late_share(delta[LATE_PORT][C_HITS] - hits_fixed,
                                             groups[hit_free].count);
  end
  if (miss_free >= 0) begin
    groups[miss_free].classified = late_share(delta[LATE_PORT][C_MISSES] - misses_fixed,
                                              groups[miss_free].count);
  end

  // what the classified frames give, the rest being late
  foreach (want[idx]) want[idx] = 0;
  foreach (want_packets[idx]) begin
    want_packets[idx] = 0;
    want_bytes[idx] = 0;
  end
  foreach (reason_want[idx]) reason_want[idx] = 0;
  forwarded = 0;
  records = 0;
  to_host = 0;
  split = "";
  foreach (groups[idx]) begin
    inv_outcome outcome;
    longint count;
    longint classified;
    outcome = groups[idx].outcome;
    count = groups[idx].count;
    classified = groups[idx].classified;
    want[C_FRAMES_IN] += count;
    want[C_BYTES_IN] += count * groups[idx].length;
    want[C_LATE] += count - classified;
    if (outcome.rule != null) begin
      int unsigned kind;
      want[C_HITS] += classified;
      kind = outcome.rule.rule_id - LATE_RULE_BASE;
      want_packets[kind] += classified;
      want_bytes[kind] += classified * groups[idx].length;
    end else begin
      want[C_MISSES] += classified;
    end
    case (outcome.fate)
      FATE_DROP_ACTION: want[C_ACTION] += classified;
      FATE_DROP_TTL: want[C_TTL] += classified;
      FATE_DROP_MISS: want[C_MISS_DROP] += classified;
      FATE_EDIT_HOST: want[C_EDIT_HOST] += classified;
      FATE_TO_HOST: to_host += classified;
      default: ;
    endcase
    if (outcome.forwards()) forwarded += classified;
    if (outcome.record) begin
      records += classified;
      reason_want[outcome.reason] += classified;
    end
    if (idx != 0) split = {split, ", "};
    split = {split, $sformatf("%0d of %0d %s classified", classified, count, groups[idx].name)};
  end

  // every port counter but the records
  for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
    if (idx == C_EXC_SENT || idx == C_EXC_REF) continue;
    check(delta[LATE_PORT][idx] == want[idx], $sformatf(
          "%s: port %0d %s grew by %0d, %0d expected (%s)", what, LATE_PORT, counter_name(idx),
          delta[LATE_PORT][idx], want[idx], split));
  end

  // records and tx frames
  check(delta[LATE_PORT][C_EXC_SENT] + delta[LATE_PORT][C_EXC_REF] == records, $sformatf(
        "%s: port %0d EXC_SENT + EXC_REFUSED grew by %0d + %0d, %0d records expected (%s)", what,
        LATE_PORT, delta[LATE_PORT][C_EXC_SENT], delta[LATE_PORT][C_EXC_REF], records, split));
  check(delta[LATE_PORT][C_EXC_SENT] == rec_seen[LATE_PORT], $sformatf(
        "%s: port %0d EXC_SENT grew by %0d, %0d records seen", what, LATE_PORT,
        delta[LATE_PORT][C_EXC_SENT], rec_seen[LATE_PORT]));
  for (int reason = 1; reason < 8; reason++) begin
    check(reason_seen[reason] <= reason_want[reason], $sformatf(
          "%s: %0d records of reason %0d from port %0d, at most %0d expected (%s)", what,
          reason_seen[reason], reason, LATE_PORT, reason_want[reason], split));
  end
  if (tokens_full) begin
    check(delta[LATE_PORT][C_EXC_REF] == 0, $sformatf(
          "%s: %0d records refused from a full bucket", what, delta[LATE_PORT][C_EXC_REF]));
  end
  check(tx_seen[LATE_PORT] == forwarded, $sformatf(
        "%s: %0d frames on tx%0d, %0d expected (%s)", what, tx_seen[LATE_PORT], LATE_PORT,
        forwarded, split));

  // the idle port
  for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
    check(delta[1-LATE_PORT][idx] == 0, $sformatf(
          "%s: idle port %0d %s grew by %0d", what, 1 - LATE_PORT, counter_name(idx),
          delta[1-LATE_PORT][idx]));
  end
  check(tx_seen[1-LATE_PORT] == 0 && rec_seen[1-LATE_PORT] == 0, $sformatf(
        "%s: idle port %0d left %0d frames and %0d records", what, 1 - LATE_PORT,
        tx_seen[1-LATE_PORT], rec_seen[1-LATE_PORT]));

  // the three identities over the phase
  in_sum = delta[LATE_PORT][C_HITS] + delta[LATE_PORT][C_MISSES] + delta[LATE_PORT][C_RUNT] +
      delta[LATE_PORT][C_MAC_ERR] + delta[LATE_PORT][C_OVERSIZE] + delta[LATE_PORT][C_NOT_READY] +
      delta[LATE_PORT][C_LATE];
  check(in_sum == delta[LATE_PORT][C_FRAMES_IN], $sformatf(
        "%s: FRAMES_IN grew by %0d, HITS + MISSES + ingress drops + DROP_LATE by %0d", what,
        delta[LATE_PORT][C_FRAMES_IN], in_sum));
  tx_sum = delta[LATE_PORT][C_HITS] + delta[LATE_PORT][C_MISSES] - delta[LATE_PORT][C_ACTION] -
      delta[LATE_PORT][C_TTL] - delta[LATE_PORT][C_EDIT_HOST] - delta[LATE_PORT][C_MISS_DROP] -
      delta[LATE_PORT][C_OUT_FULL];
  check(tx_sum == tx_seen[LATE_PORT], $sformatf(
        {"%s: %0d frames on tx, HITS + MISSES - DROP_ACTION - DROP_TTL - EDIT_HOST - ",
         "DROP_MISS - DROP_OUT_FULL grew by %0d"}, what, tx_seen[LATE_PORT], tx_sum));
  rec_sum = delta[LATE_PORT][C_MISSES] + delta[LATE_PORT][C_TTL] +
      delta[LATE_PORT][C_EDIT_HOST] + to_host;
  check(delta[LATE_PORT][C_EXC_SENT] + delta[LATE_PORT][C_EXC_REF] == rec_sum, $sformatf(
        "%s: EXC_SENT + EXC_REFUSED grew by %0d, MISSES + DROP_TTL + EDIT_HOST + TO_HOST by %0d",
        what, delta[LATE_PORT][C_EXC_SENT] + delta[LATE_PORT][C_EXC_REF], rec_sum));

  // the first two identities since reset
  for (int port = 0; port < 2; port++) begin
    logic [31:0] value[NUM_COUNTERS];
    logic [31:0] total_in;
    logic [31:0] total_tx;
    value = closing.counts[port];
    total_in = value[C_HITS] + value[C_MISSES] + value[C_RUNT] + value[C_MAC_ERR] +
        value[C_OVERSIZE] + value[C_NOT_READY] + value[C_LATE];
    total_tx = value[C_HITS] + value[C_MISSES] - value[C_ACTION] - value[C_TTL] -
        value[C_EDIT_HOST] - value[C_MISS_DROP] - value[C_OUT_FULL];
    check(total_in == value[C_FRAMES_IN], $sformatf(
          "%s: port %0d FRAMES_IN %0d, HITS + MISSES + ingress drops + DROP_LATE %0d", what,
          port, value[C_FRAMES_IN], total_in));
    check(longint'(total_tx) == tx_total[port] + tx_seen[port], $sformatf(
          "%s: port %0d has %0d frames on tx since reset, its counters give %0d", what, port,
          tx_total[port] + tx_seen[port], total_tx));
  end

  // a late frame counts in no rule
  for (int kind = 0; kind < int'(LATE_KINDS); kind++) begin
    longint packets;
    longint bytes;
    packets = longint'(closing.packets[kind] - opening.packets[kind]);
    bytes = longint'(closing.bytes[kind] - opening.bytes[kind]);
    check(packets == want_packets[kind] && bytes == want_bytes[kind], $sformatf(
          "%s: rule %0d counted %0d packets %0d bytes, %0d and %0d expected (%s)", what,
          LATE_RULE_BASE + kind, packets, bytes, want_packets[kind], want_bytes[kind], split));
  end

  note($sformatf(
       {"%s: %s. HITS +%0d MISSES +%0d DROP_LATE +%0d DROP_ACTION +%0d DROP_TTL +%0d ",
        "DROP_MISS +%0d EDIT_HOST +%0d EXC_SENT +%0d EXC_REFUSED +%0d, %0d frames on tx"},
       what, split, delta[LATE_PORT][C_HITS], delta[LATE_PORT][C_MISSES],
       delta[LATE_PORT][C_LATE], delta[LATE_PORT][C_ACTION], delta[LATE_PORT][C_TTL],
       delta[LATE_PORT][C_MISS_DROP], delta[LATE_PORT][C_EDIT_HOST],
       delta[LATE_PORT][C_EXC_SENT], delta[LATE_PORT][C_EXC_REF], tx_seen[LATE_PORT]));
  settle();
endtask

// =============================================================================
// Cases
// =============================================================================
// One-beat frames of one kind on every cycle of port 1 from a cycle of the
// given parity, then a miss of the given length with its beats back to
// back right behind them. The same frames follow within line rate, where
// every one must be classified.
task automatic late_case(input string what, input ahead_kind_e kind, input int unsigned ahead,
                         input int unsigned length, input int unsigned parity, output bit late);
  late_group_t groups[$];
  late_snap opening;
  inv_frame list[$];
  inv_frame burst[$];
  inv_frame single[$];
  inv_frame behind;
  inv_frame spare;
  longint start;

  // beyond line rate
  for (int idx = 0; idx < int'(ahead); idx++) list.push_back(late_ahead_frame(kind));
  behind = late_miss_frame(length);
  single.push_back(behind);
  groups.push_back(late_group("ahead", list, 1'b1));
  groups.push_back(late_group("behind", single, 1'b1));
  check(groups[0].outcome.rule != null && groups[1].outcome.rule == null, $sformatf(
        "%s: the model gives %s ahead and %s behind", what, groups[0].outcome.describe(),
        groups[1].outcome.describe()));
  burst = list;
  burst.push_back(behind);
  late_take(opening);
  allow_late[LATE_PORT] = 1'b1;
  start = cycle + 4;
  if (start % 2 != parity) start++;
  burst[0].not_before = start;
  foreach (burst[idx]) begin
    burst[idx].burst = 1'b1;
    send_frame(burst[idx]);
  end
  wait_sources();
  foreach (burst[idx]) begin
    check(burst[idx].first_cycle == start + idx, $sformatf(
          "%s: frame %0d of the burst began at %0d, planned at %0d", what, idx,
          burst[idx].first_cycle, start + idx));
  end
  check(behind.last_cycle == behind.first_cycle + behind.beats() - 1, $sformatf(
        "%s: %0d beats from %0d to %0d", what, behind.beats(), behind.first_cycle,
        behind.last_cycle));
  late_settle(what, opening, groups, 1'b0);
  allow_late[LATE_PORT] = 1'b0;
  late = (groups[1].classified == 0);

  // within line rate
  list.delete();
  groups.delete();
  for (int idx = 0; idx < int'(LATE_AFTER); idx++) list.push_back(late_ahead_frame(kind));
  behind = late_miss_frame(length);
  spare = late_miss_frame(LATE_SHORT);
  single = '{behind};
  groups.push_back(late_group("ahead", list, 1'b0));
  groups.push_back(late_group("behind", single, 1'b0));
  single = '{spare};
  groups.push_back(late_group("short miss", single, 1'b0));
  late_take(opening);
  foreach (list[idx]) send_frame(list[idx]);
  send_frame(behind);
  send_frame(spare);
  wait_sources();
  late_settle({what, ", line rate after"}, opening, groups, 1'b1);
endtask

// Every length behind one kind of frame ahead, the burst starting on an
// even and on an odd cycle, because which frames are late depends on the
// phase of the counter lanes. A store-and-forward and a cut-through frame
// must each be late at least once, or the case was not reached.
task automatic late_cases_now(input string what, input ahead_kind_e kind,
                              input int unsigned ahead);
  int unsigned lengths[$];
  int unsigned store_late;
  int unsigned cut_late;
  string seen;
  lengths = '{3000, CUT_SPAN * KEEP_W + KEEP_W + 1, CUT_SPAN * KEEP_W + KEEP_W, LATE_SHORT};
  store_late = 0;
  cut_late = 0;
  seen = "";
  for (int parity = 0; parity < 2; parity++) begin
    foreach (lengths[idx]) begin
      bit late;
      bit store;
      string mode;
      string fate;
      string side;
      store = ((lengths[idx] + KEEP_W - 1) / KEEP_W - 1 > CUT_SPAN);
      mode = "cut-through";
      if (store) mode = "store-and-forward";
      side = "even";
      if (parity != 0) side = "odd";
      late_case($sformatf("%s, %0d ahead from an %s cycle, %0d-byte %s miss", what, ahead,
                          side, lengths[idx], mode), kind, ahead,
                lengths[idx], parity, late);
      if (late && store) store_late++;
      if (late && !store) cut_late++;
      fate = "classified";
      if (late) fate = "late";
      seen = {seen, $sformatf(" %0d/%0d %s", lengths[idx], parity, fate)};
    end
  end
  check(store_late > 0, $sformatf(
        "%s: no store-and-forward frame behind %0d frames was late (%s), case not reached", what,
        ahead, seen));
  check(cut_late > 0, $sformatf(
        "%s: no cut-through frame behind %0d frames was late (%s), case not reached", what,
        ahead, seen));
  note($sformatf("%s, %0d ahead: %0d store-and-forward and %0d cut-through frames late (%s)",
                 what, ahead, store_late, cut_late, seen));
endtask

// Every caller hands its cases to one process, so the case code exists once
// in the compiled model instead of once per call.
string       late_what;
ahead_kind_e late_kind;
int unsigned late_ahead;
bit          late_request;
bit          late_done;

task automatic late_cases(input string what, input ahead_kind_e kind, input int unsigned ahead);
  late_what = what;
  late_kind = kind;
  late_ahead = ahead;
  late_done = 1'b0;
  late_request = 1'b1;
  wait (late_done);
endtask

initial begin
  late_request = 1'b0;
  late_done = 1'b0;
  forever begin
    wait (late_request);
    late_request = 1'b0;
    late_cases_now(late_what, late_kind, late_ahead);
    late_done = 1'b1;
  end
end

// =============================================================================
// late_store_forward
// =============================================================================
task automatic test_late_store_forward();
  start_up();
  graph_now = reset_graph();
  setup_profiles();
  late_rules();

  // port 1 drops its misses
  set_miss_cfg(1'b1, 8'd0, 1'b0, 8'd0);
  late_cases("(a) miss policy", AHEAD_DROP, 24);
  late_cases("(b) DROP action", AHEAD_DROP, 60);
  late_cases("(c) TTL of 1", AHEAD_TTL, 24);
  late_cases("(c) TTL of 1", AHEAD_TTL, 60);

  // tunneled frames with an L3 edit go to the host
  program_graph(ipv6_vxlan_graph());
  late_cases("(d) tunnel edit", AHEAD_TUNNEL, 24);
  late_cases("(d) tunnel edit", AHEAD_TUNNEL, 60);

  // port 1 delivers its misses
  set_miss_cfg(1'b1, 8'd0, 1'b1, 8'(LATE_MISS_QUEUE));
  late_cases("(f) forwarded", AHEAD_FORWARD, 24);
  late_cases("(f) forwarded", AHEAD_FORWARD, 60);

  for (int kind = 0; kind < int'(LATE_KINDS); kind++) check_stats(LATE_RULE_BASE + kind);
endtask

// =============================================================================
// Dispatch
// =============================================================================
`TB_TEST(late_store_forward)
