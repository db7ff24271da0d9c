// =============================================================================
// tb_stats.sv : inv_stats testbench, frame ops, host ops and scans
// =============================================================================

`timescale 1ns / 1ps

module tb_stats
  import inv_pkg::*;
  import inv_tb_pkg::*;
#(
    // zero selects the small rule space of the na point
    parameter int unsigned NUM_BANKS       = 0,
    parameter int unsigned BANK_ENTRIES    = 1024,
    parameter int unsigned TCAM_ENTRIES    = 64,
    parameter int unsigned TCAM_SLICE_BITS = 8
);

  localparam int unsigned SMALL_RULE_IDS = 16;
  localparam int unsigned RULE_IDS = (NUM_BANKS == 0) ? SMALL_RULE_IDS : rule_ids(
      NUM_BANKS, BANK_ENTRIES, TCAM_ENTRIES
  );
  localparam int unsigned MAX_CYCLES = 400000;

  // ===========================================================================
  // Clock, reset, DUTs
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic     [          1:0] fop_valid;
  inv_fop_t [          1:0] fop;
  logic                     host_valid;
  inv_hop_t                 host;
  logic                     scan_valid;
  logic     [RULE_ID_W-1:0] scan_rule;

  // two sources, lane = source
  logic     [          1:0] dut2_fop_full;
  logic     [          1:0] dut2_retire;
  logic                     dut2_host_ready;
  logic                     dut2_host_rsp_valid;
  logic     [         63:0] dut2_host_packets;
  logic     [         63:0] dut2_host_bytes;
  logic                     dut2_scan_ready;
  logic                     dut2_scan_rsp_valid;
  logic                     dut2_scan_hit;

  // one source, lane toggles per hit
  logic     [          0:0] dut1_fop_full;
  logic     [          0:0] dut1_retire;
  logic                     dut1_host_ready;
  logic                     dut1_host_rsp_valid;
  logic     [         63:0] dut1_host_packets;
  logic     [         63:0] dut1_host_bytes;
  logic                     dut1_scan_ready;
  logic                     dut1_scan_rsp_valid;
  logic                     dut1_scan_hit;

  // DUT under test: two sources, one source, two sources with 16-bit counters
  localparam int unsigned NARROW_W = 16;
  int unsigned     dut_sel;
  bit              single_src;
  int unsigned     count_w;
  longint unsigned count_mask;

  assign single_src = (dut_sel == 1);

  inv_stats #(
      .RULE_IDS(RULE_IDS),
      .NUM_SRCS(2)
  ) u_dut2 (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fop_valid_i     ((dut_sel == 0) ? fop_valid : 2'b00),
      .fop_i           (fop),
      .fop_full_o      (dut2_fop_full),
      .retire_o        (dut2_retire),
      .host_valid_i    (host_valid && (dut_sel == 0)),
      .host_i          (host),
      .host_ready_o    (dut2_host_ready),
      .host_rsp_valid_o(dut2_host_rsp_valid),
      .host_packets_o  (dut2_host_packets),
      .host_bytes_o    (dut2_host_bytes),
      .scan_valid_i    (scan_valid && (dut_sel == 0)),
      .scan_rule_i     (scan_rule),
      .scan_ready_o    (dut2_scan_ready),
      .scan_rsp_valid_o(dut2_scan_rsp_valid),
      .scan_hit_o      (dut2_scan_hit)
  );

  inv_stats #(
      .RULE_IDS(RULE_IDS),
      .NUM_SRCS(1)
  ) u_dut1 (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fop_valid_i     (single_src ? fop_valid[0:0] : 1'b0),
      .fop_i           (fop[0:0]),
      .fop_full_o      (dut1_fop_full),
      .retire_o        (dut1_retire),
      .host_valid_i    (host_valid && single_src),
      .host_i          (host),
      .host_ready_o    (dut1_host_ready),
      .host_rsp_valid_o(dut1_host_rsp_valid),
      .host_packets_o  (dut1_host_packets),
      .host_bytes_o    (dut1_host_bytes),
      .scan_valid_i    (scan_valid && single_src),
      .scan_rule_i     (scan_rule),
      .scan_ready_o    (dut1_scan_ready),
      .scan_rsp_valid_o(dut1_scan_rsp_valid),
      .scan_hit_o      (dut1_scan_hit)
  );

  // two sources, narrow counters, so the half carries are reached
  logic [ 1:0] dutn_fop_full;
  logic [ 1:0] dutn_retire;
  logic        dutn_host_ready;
  logic        dutn_host_rsp_valid;
  logic [63:0] dutn_host_packets;
  logic [63:0] dutn_host_bytes;
  logic        dutn_scan_ready;
  logic        dutn_scan_rsp_valid;
  logic        dutn_scan_hit;

  inv_stats #(
      .RULE_IDS(RULE_IDS),
      .NUM_SRCS(2),
      .COUNT_W (NARROW_W)
  ) u_dutn (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fop_valid_i     ((dut_sel == 2) ? fop_valid : 2'b00),
      .fop_i           (fop),
      .fop_full_o      (dutn_fop_full),
      .retire_o        (dutn_retire),
      .host_valid_i    (host_valid && (dut_sel == 2)),
      .host_i          (host),
      .host_ready_o    (dutn_host_ready),
      .host_rsp_valid_o(dutn_host_rsp_valid),
      .host_packets_o  (dutn_host_packets),
      .host_bytes_o    (dutn_host_bytes),
      .scan_valid_i    (scan_valid && (dut_sel == 2)),
      .scan_rule_i     (scan_rule),
      .scan_ready_o    (dutn_scan_ready),
      .scan_rsp_valid_o(dutn_scan_rsp_valid),
      .scan_hit_o      (dutn_scan_hit)
  );

  // lane harness of the formal proof, driven at random in lane_sva
  localparam int unsigned FV_RULE_IDS = 4;
  localparam int unsigned FV_COUNT_W = 8;

  logic             fv_op_valid;
  logic [      2:0] fv_op_kind;
  logic [      1:0] fv_op_rule;
  logic [LEN_W-1:0] fv_op_bytes;
  logic             fv_check;

  inv_stats_fv #(
      .RULE_IDS(FV_RULE_IDS),
      .COUNT_W (FV_COUNT_W)
  ) u_fv (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .op_valid_i(fv_op_valid),
      .op_kind_i (fv_op_kind),
      .op_rule_i (fv_op_rule),
      .op_bytes_i(fv_op_bytes),
      .check_o   (fv_check)
  );

  // outputs of the DUT under test
  logic [ 1:0] fop_full;
  logic [ 1:0] retire;
  logic        host_ready;
  logic        host_rsp_valid;
  logic [63:0] host_packets;
  logic [63:0] host_bytes;
  logic        scan_ready;
  logic        scan_rsp_valid;
  logic        scan_hit;

  always_comb begin
    if (single_src) begin
      fop_full       = {1'b1, dut1_fop_full};
      retire         = {1'b0, dut1_retire};
      host_ready     = dut1_host_ready;
      host_rsp_valid = dut1_host_rsp_valid;
      host_packets   = dut1_host_packets;
      host_bytes     = dut1_host_bytes;
      scan_ready     = dut1_scan_ready;
      scan_rsp_valid = dut1_scan_rsp_valid;
      scan_hit       = dut1_scan_hit;
    end else if (dut_sel == 2) begin
      fop_full       = dutn_fop_full;
      retire         = dutn_retire;
      host_ready     = dutn_host_ready;
      host_rsp_valid = dutn_host_rsp_valid;
      host_packets   = dutn_host_packets;
      host_bytes     = dutn_host_bytes;
      scan_ready     = dutn_scan_ready;
      scan_rsp_valid = dutn_scan_rsp_valid;
      scan_hit       = dutn_scan_hit;
    end else begin
      fop_full       = dut2_fop_full;
      retire         = dut2_retire;
      host_ready     = dut2_host_ready;
      host_rsp_valid = dut2_host_rsp_valid;
      host_packets   = dut2_host_packets;
      host_bytes     = dut2_host_bytes;
      scan_ready     = dut2_scan_ready;
      scan_rsp_valid = dut2_scan_rsp_valid;
      scan_hit       = dut2_scan_hit;
    end
  end

  // lane issue ports of the DUT under test, for the occupancy report
  logic [1:0] lane_issue;
  logic [1:0] lane_add;

  always_comb begin
    case (dut_sel)
      1: begin
        lane_issue = {u_dut1.g_lane[1].u_lane.issue_valid_i, u_dut1.g_lane[0].u_lane.issue_valid_i};
        lane_add = {u_dut1.g_lane[1].u_lane.issue_add_i, u_dut1.g_lane[0].u_lane.issue_add_i};
      end
      2: begin
        lane_issue = {u_dutn.g_lane[1].u_lane.issue_valid_i, u_dutn.g_lane[0].u_lane.issue_valid_i};
        lane_add = {u_dutn.g_lane[1].u_lane.issue_add_i, u_dutn.g_lane[0].u_lane.issue_add_i};
      end
      default: begin
        lane_issue = {u_dut2.g_lane[1].u_lane.issue_valid_i, u_dut2.g_lane[0].u_lane.issue_valid_i};
        lane_add = {u_dut2.g_lane[1].u_lane.issue_add_i, u_dut2.g_lane[0].u_lane.issue_add_i};
      end
    endcase
  end

  // ===========================================================================
  // Checks and bookkeeping
  // ===========================================================================

  `include "tb_checks.svh"

  int unsigned exact_checks;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int unsigned     rule;
    longint unsigned acc_cycle;
    longint unsigned ret_cycle;
  } hit_rec_t;

  typedef struct {
    inv_fop_e    kind;
    int unsigned rule;
    int unsigned bytes;
    int unsigned id;
  } pend_fop_t;

  typedef struct {
    inv_hop_e        kind;
    int unsigned     rule;
    longint unsigned acc_cycle;
    longint unsigned low_pk;
    longint unsigned low_by;
  } pend_host_t;

  typedef struct {
    int unsigned     rule;
    longint unsigned acc_cycle;
  } pend_scan_t;

  // per rule: accepted and retired hits, and what host ops took out
  longint unsigned acc_pk         [RULE_IDS];
  longint unsigned acc_by         [RULE_IDS];
  longint unsigned ret_pk         [RULE_IDS];
  longint unsigned ret_by         [RULE_IDS];
  longint unsigned taken_pk       [RULE_IDS];
  longint unsigned taken_by       [RULE_IDS];
  int unsigned     inflight       [RULE_IDS];
  bit              blocked        [RULE_IDS];
  bit              known          [RULE_IDS];
  // last op that cleared the hit bits (scan or clear), accept and response
  longint unsigned last_scan_acc  [RULE_IDS];
  longint unsigned last_scan_rsp  [RULE_IDS];
  int unsigned     hit_ids        [RULE_IDS]     [$];

  hit_rec_t        hits           [int unsigned];
  int unsigned     next_hit_id;
  pend_fop_t       pend_fop       [       2]     [$];
  pend_host_t      pend_host      [       $];
  pend_scan_t      pend_scan      [       $];
  longint unsigned fops_accepted  [       2];
  longint unsigned fops_retired   [       2];

  // latency of host ops, accept to response
  longint unsigned host_lat_sum;
  longint unsigned host_lat_max;
  longint unsigned host_lat_count;
  longint unsigned scan_count;
  longint unsigned lane_busy      [       2];
  longint unsigned lane_frame     [       2];
  longint unsigned fop_refused    [       2];
  longint unsigned measure_cycles;

  function automatic void model_reset();
    for (int unsigned rule = 0; rule < RULE_IDS; rule++) begin
      acc_pk[rule]        = 0;
      acc_by[rule]        = 0;
      ret_pk[rule]        = 0;
      ret_by[rule]        = 0;
      taken_pk[rule]      = 0;
      taken_by[rule]      = 0;
      inflight[rule]      = 0;
      blocked[rule]       = 0;
      known[rule]         = 0;
      last_scan_acc[rule] = 0;
      last_scan_rsp[rule] = 0;
      hit_ids[rule].delete();
    end
    hits.delete();
    for (int src = 0; src < 2; src++) begin
      pend_fop[src].delete();
      fops_accepted[src] = 0;
      fops_retired[src]  = 0;
    end
    pend_host.delete();
    pend_scan.delete();
  endfunction

  function automatic void on_fop_accept(input int src, input inv_fop_t op);
    pend_fop_t entry;
    entry.kind  = op.kind;
    entry.rule  = int'(op.rule_id);
    entry.bytes = int'(op.bytes);
    entry.id    = 0;
    fops_accepted[src]++;
    if (op.kind == FOP_HIT) begin
      if (!known[entry.rule] || blocked[entry.rule]) begin
        fail($sformatf("tb sent a hit to rule %0d that is unknown or blocked", entry.rule));
      end
      acc_pk[entry.rule] += 1;
      acc_by[entry.rule] += longint'(entry.bytes);
      inflight[entry.rule]++;
      next_hit_id++;
      entry.id = next_hit_id;
      hits[entry.id] = '{rule: entry.rule, acc_cycle: cycle, ret_cycle: 0};
      hit_ids[entry.rule].push_back(entry.id);
    end
    pend_fop[src].push_back(entry);
  endfunction

  function automatic void on_retire(input int src);
    pend_fop_t entry;
    if (pend_fop[src].size() == 0) begin
      fail($sformatf("retire on source %0d with no frame op pending", src));
      return;
    end
    entry = pend_fop[src].pop_front();
    fops_retired[src]++;
    if (entry.kind == FOP_HIT) begin
      ret_pk[entry.rule] += 1;
      ret_by[entry.rule] += longint'(entry.bytes);
      inflight[entry.rule]--;
      hits[entry.id].ret_cycle = cycle;
    end
  endfunction

  // A response lies between what had retired when the op was accepted and
  // what had been accepted before the response, less what host ops took out.
  // Counts are compared modulo the counter width; a window as wide as the
  // counter range gives no check.
  function automatic bit in_window(input longint unsigned value, input longint unsigned low,
                                   input longint unsigned width);
    if (count_w < 64 && width > count_mask) return 1'b1;
    return ((value - low) & count_mask) <= width;
  endfunction

  function automatic void on_host_rsp(input longint unsigned packets, input longint unsigned bytes);
    pend_host_t      entry;
    longint unsigned low_pk;
    longint unsigned low_by;
    longint unsigned width_pk;
    longint unsigned width_by;
    longint unsigned lat;
    if (pend_host.size() == 0) begin
      fail("host response with no host op pending");
      return;
    end
    entry    = pend_host.pop_front();
    low_pk   = entry.low_pk - taken_pk[entry.rule];
    low_by   = entry.low_by - taken_by[entry.rule];
    width_pk = acc_pk[entry.rule] - entry.low_pk;
    width_by = acc_by[entry.rule] - entry.low_by;
    // a rule that was never cleared holds whatever the RAM held
    if (known[entry.rule]) begin
      check(in_window(packets, low_pk, width_pk), $sformatf(
            "rule %0d packets %0d outside [%0d, +%0d]",
            entry.rule,
            packets,
            low_pk & count_mask,
            width_pk
            ));
      check(
          in_window(bytes, low_by, width_by), $sformatf(
          "rule %0d bytes %0d outside [%0d, +%0d]", entry.rule, bytes, low_by & count_mask, width_by
          ));
      if (width_pk == 0) exact_checks++;
    end
    case (entry.kind)
      HOP_READ_CLEAR: begin
        taken_pk[entry.rule] += packets;
        taken_by[entry.rule] += bytes;
      end
      HOP_CLEAR: begin
        if (inflight[entry.rule] != 0 || width_pk != 0) begin
          fail($sformatf("tb cleared rule %0d under traffic", entry.rule));
        end
        taken_pk[entry.rule]      = acc_pk[entry.rule];
        taken_by[entry.rule]      = acc_by[entry.rule];
        known[entry.rule]         = 1'b1;
        blocked[entry.rule]       = 1'b0;
        last_scan_acc[entry.rule] = entry.acc_cycle;
        last_scan_rsp[entry.rule] = cycle;
        hit_ids[entry.rule].delete();
      end
      default: ;
    endcase
    lat = cycle - entry.acc_cycle;
    host_lat_sum += lat;
    host_lat_count++;
    if (lat > host_lat_max) host_lat_max = lat;
  endfunction

  // A scan must see a hit that was accepted after the previous scan answered
  // and retired before this one was accepted, and must not report one when
  // every hit accepted before its answer had retired before the previous
  // scan was accepted.
  function automatic void on_scan_rsp(input bit hit);
    pend_scan_t  entry;
    bit          must_hit;
    bit          may_hit;
    int unsigned keep     [$];
    if (pend_scan.size() == 0) begin
      fail("scan response with no scan pending");
      return;
    end
    entry    = pend_scan.pop_front();
    must_hit = 1'b0;
    may_hit  = 1'b0;
    foreach (hit_ids[entry.rule][idx]) begin
      hit_rec_t rec;
      rec = hits[hit_ids[entry.rule][idx]];
      if (rec.acc_cycle > last_scan_rsp[entry.rule] && rec.ret_cycle != 0
          && rec.ret_cycle <= entry.acc_cycle) begin
        must_hit = 1'b1;
      end
      if (rec.ret_cycle == 0 || rec.ret_cycle > last_scan_acc[entry.rule]) begin
        may_hit = 1'b1;
      end
    end
    if (known[entry.rule]) begin
      if (must_hit) check(hit, $sformatf("scan of rule %0d missed a hit", entry.rule));
      if (!may_hit) check(!hit, $sformatf("scan of rule %0d reported a stale hit", entry.rule));
    end
    // hits that retired before this scan was accepted no longer matter
    foreach (hit_ids[entry.rule][idx]) begin
      int unsigned id;
      id = hit_ids[entry.rule][idx];
      if (hits[id].ret_cycle != 0 && hits[id].ret_cycle <= entry.acc_cycle) begin
        hits.delete(id);
      end else begin
        keep.push_back(id);
      end
    end
    hit_ids[entry.rule]       = keep;
    last_scan_acc[entry.rule] = entry.acc_cycle;
    last_scan_rsp[entry.rule] = cycle;
    scan_count++;
  endfunction

  // ===========================================================================
  // Stimulus state
  // ===========================================================================

  typedef enum int {
    PAT_IDLE,
    PAT_FULL,
    PAT_LINE,
    PAT_RANDOM,
    PAT_EVERY_OTHER,
    PAT_TWO_OF_THREE
  } pattern_e;

  pattern_e    pattern         [2];
  int unsigned pattern_left    [2];
  int unsigned line_phase      [2];
  bit          traffic_on;
  bit          random_patterns;
  int unsigned pool            [$];
  int unsigned hot             [$];
  int unsigned hot_percent;
  int unsigned miss_percent;
  int unsigned host_percent;
  int unsigned scan_percent;
  int unsigned rc_percent;
  bit          host_on;
  bit          scan_on;
  bit          host_busy_wait;
  int unsigned host_rule_pick;
  inv_hop_e    host_kind_pick;

  function automatic int unsigned pick_rule();
    int unsigned rule;
    for (int tries = 0; tries < 8; tries++) begin
      if (hot.size() != 0 && ($urandom_range(99) < hot_percent)) begin
        rule = hot[$urandom_range(hot.size()-1)];
      end else begin
        rule = pool[$urandom_range(pool.size()-1)];
      end
      if (!blocked[rule]) return rule;
    end
    return RULE_IDS;
  endfunction

  function automatic bit pattern_fires(input int src);
    case (pattern[src])
      PAT_FULL:        return 1'b1;
      PAT_LINE:        return (cycle % 3) == line_phase[src];
      PAT_RANDOM:      return $urandom_range(1) == 1;
      PAT_EVERY_OTHER: return (cycle % 2) == line_phase[src];
      PAT_TWO_OF_THREE: return (cycle % 3) != line_phase[src];
      default:         return 1'b0;
    endcase
  endfunction

  function automatic void next_pattern(input int src);
    int unsigned roll;
    if (!random_patterns) return;
    if (pattern_left[src] != 0) begin
      pattern_left[src]--;
      return;
    end
    roll = $urandom_range(99);
    if (roll < 15) pattern[src] = PAT_IDLE;
    else if (roll < 40) pattern[src] = PAT_FULL;
    else if (roll < 75) pattern[src] = PAT_LINE;
    else pattern[src] = PAT_RANDOM;
    line_phase[src]   = $urandom_range(2);
    pattern_left[src] = $urandom_range(400, 40);
  endfunction

  // ===========================================================================
  // Cycle loop: drive at the falling edge, sample after inputs settle
  // ===========================================================================

  bit fop_pending  [2];
  bit host_pending;
  bit scan_pending;

  bit fv_on;

  function automatic void drive();
    fv_op_valid = fv_on && ($urandom_range(99) < 80);
    fv_op_kind  = ($urandom_range(1) == 1) ? 3'd0 : 3'($urandom_range(7));
    fv_op_rule  = 2'($urandom_range(FV_RULE_IDS - 1));
    fv_op_bytes = LEN_W'($urandom);
    for (int src = 0; src < 2; src++) begin
      // a frame op that was not taken is withdrawn; the source only sends
      // while the FIFO reports room
      fop_valid[src] = 1'b0;
      next_pattern(src);
      if (traffic_on && !(single_src && src == 1) && pattern_fires(src) && fop_full[src]) begin
        fop_refused[src]++;
      end
      if (traffic_on && !(single_src && src == 1) && pattern_fires(src) && !fop_full[src]) begin
        int unsigned rule;
        rule = pick_rule();
        if (rule < RULE_IDS) begin
          fop_valid[src]   = 1'b1;
          fop[src].rule_id = RULE_ID_W'(rule);
          fop[src].bytes   = LEN_W'($urandom_range(16383));
          if ($urandom_range(99) < miss_percent) begin
            fop[src].kind = ($urandom_range(1) == 1) ? FOP_MISS : FOP_DISCARD;
          end else begin
            fop[src].kind = FOP_HIT;
          end
        end
      end
    end

    // host op: held until taken
    if (!host_pending && host_on && ($urandom_range(99) < host_percent)) begin
      int unsigned rule;
      int unsigned roll;
      rule = pick_rule();
      roll = $urandom_range(99);
      if (rule < RULE_IDS) begin
        host_pending = 1'b1;
        host.rule_id = RULE_ID_W'(rule);
        host.kind    = (roll < rc_percent) ? HOP_READ_CLEAR : HOP_READ;
      end
    end
    host_valid = host_pending;

    if (!scan_pending && scan_on && ($urandom_range(99) < scan_percent)) begin
      int unsigned rule;
      rule = pick_rule();
      if (rule < RULE_IDS) begin
        scan_pending = 1'b1;
        scan_rule    = RULE_ID_W'(rule);
      end
    end
    scan_valid = scan_pending;
  endfunction

  function automatic void sample ();
    // retires and responses of this cycle first, then what is accepted
    for (int src = 0; src < 2; src++) begin
      if (retire[src]) on_retire(src);
    end
    if (host_rsp_valid) on_host_rsp(host_packets, host_bytes);
    if (scan_rsp_valid) on_scan_rsp(scan_hit);

    for (int src = 0; src < 2; src++) begin
      if (fop_valid[src]) begin
        check(!fop_full[src], "frame op sent while full");
        on_fop_accept(src, fop[src]);
      end
    end
    if (host_valid && host_ready) begin
      pend_host.push_back('{kind: host.kind, rule: int'(host.rule_id), acc_cycle: cycle,
                          low_pk: ret_pk[host.rule_id], low_by: ret_by[host.rule_id]});
      host_pending = 1'b0;
    end
    if (scan_valid && scan_ready) begin
      pend_scan.push_back('{rule: int'(scan_rule), acc_cycle: cycle});
      scan_pending = 1'b0;
    end

    // lane occupancy, from the lane issue ports, for the report only
    for (int lane = 0; lane < 2; lane++) begin
      lane_busy[lane] += longint'(lane_issue[lane]);
      lane_frame[lane] += longint'(lane_issue[lane] && lane_add[lane]);
    end
    measure_cycles++;
    if (fv_check) checks++;
  endfunction

  // One process drives and samples every cycle; test threads wait on the
  // cycle event and change the stimulus state in between.
  `include "tb_cycles.svh"

  always begin
    start_cycle();
    drive();
    #1;
    if (rst_n) sample ();
    end_cycle();
  end

  // ===========================================================================
  // Directed host ops
  // ===========================================================================

  // waits for the host port, issues one op and waits for its response
  task automatic host_op(input inv_hop_e kind, input int unsigned rule);
    int unsigned left;
    while (host_pending) step();
    host_pending = 1'b1;
    host.kind    = kind;
    host.rule_id = RULE_ID_W'(rule);
    while (host_pending) step();
    left = 2000;
    while (pend_host.size() != 0 && left != 0) begin
      step();
      left--;
    end
    check(left != 0, $sformatf("host op on rule %0d got no response", rule));
  endtask

  // takes a rule out of the traffic, waits until its hits retired, clears it
  task automatic quiesce_and_clear(input int unsigned rule);
    blocked[rule] = 1'b1;
    while (inflight[rule] != 0) step();
    // let a hit accepted in this very cycle retire as well
    run_cycles(1);
    while (inflight[rule] != 0) step();
    host_op(HOP_CLEAR, rule);
  endtask

  task automatic drain();
    int unsigned left;
    traffic_on = 1'b0;
    host_on    = 1'b0;
    scan_on    = 1'b0;
    left       = 5000;
    while ((pend_fop[0].size() != 0 || pend_fop[1].size() != 0 || pend_host.size() != 0
            || pend_scan.size() != 0 || host_pending || scan_pending) && left != 0) begin
      step();
      left--;
    end
    check(left != 0, "pipeline did not drain");
    run_cycles(20);
    for (int src = 0; src < 2; src++) begin
      check(fops_accepted[src] == fops_retired[src], $sformatf(
            "source %0d accepted %0d retired %0d", src, fops_accepted[src], fops_retired[src]));
    end
  endtask

  // every known rule read and compared exactly
  task automatic final_check();
    drain();
    foreach (known[rule]) begin
      if (known[rule]) begin
        longint unsigned exact_before;
        exact_before = exact_checks;
        host_op(HOP_READ, rule);
        check(exact_checks == exact_before + 1, $sformatf("final read of rule %0d not exact", rule
              ));
      end
    end
  endtask

  task automatic clear_pool();
    foreach (pool[idx]) begin
      quiesce_and_clear(pool[idx]);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic setup_pool(input int unsigned size);
    pool.delete();
    hot.delete();
    if (RULE_IDS <= size) begin
      for (int unsigned rule = 0; rule < RULE_IDS; rule++) pool.push_back(rule);
    end else begin
      // spread over the whole range, first and last rule included
      pool.push_back(0);
      pool.push_back(RULE_IDS - 1);
      while (pool.size() < size) begin
        int unsigned rule;
        rule = $urandom_range(RULE_IDS - 1);
        if (!(rule inside {pool})) pool.push_back(rule);
      end
    end
    hot.push_back(pool[1]);
    hot.push_back(pool[2]);
    hot.push_back(pool[3]);
  endtask

  task automatic report_measure(input string name);
    $display("MEASURE %s host_latency_avg=%0.1f host_latency_max=%0d host_ops=%0d scans=%0d", name,
             (host_lat_count == 0) ? 0.0 : real'(host_lat_sum) / real'(host_lat_count),
             host_lat_max, host_lat_count, scan_count);
    $display(
        "MEASURE %s lane0_busy=%0.3f lane0_frame=%0.3f lane1_busy=%0.3f lane1_frame=%0.3f", name,
        real'(lane_busy[0]) / real'(measure_cycles), real'(lane_frame[0]) / real'(measure_cycles),
        real'(lane_busy[1]) / real'(measure_cycles), real'(lane_frame[1]) / real'(measure_cycles));
  endtask

  task automatic reset_measure();
    host_lat_sum   = 0;
    host_lat_max   = 0;
    host_lat_count = 0;
    scan_count     = 0;
    lane_busy      = '{0, 0};
    lane_frame     = '{0, 0};
    fop_refused    = '{0, 0};
    measure_cycles = 0;
  endtask

  // Both sources hit one rule on every cycle, then one source alternates
  // between two rules, with read-and-clears taken under the traffic.
  task automatic test_forward_b2b();
    int unsigned rule_a;
    int unsigned rule_b;
    setup_pool(8);
    clear_pool();
    rule_a = pool[1];
    rule_b = pool[2];
    hot.delete();
    hot.push_back(rule_a);
    hot_percent  = 100;
    miss_percent = 0;
    pattern      = '{PAT_FULL, PAT_FULL};
    traffic_on   = 1'b1;
    run_cycles(300);
    // read-and-clear while both sources keep hitting, between bursts
    for (int round = 0; round < 20; round++) begin
      pattern = '{PAT_FULL, PAT_FULL};
      run_cycles($urandom_range(60, 5));
      pattern = '{PAT_LINE, PAT_LINE};
      line_phase = '{0, 1};
      host_percent = 0;
      host_on = 1'b0;
      host_op(($urandom_range(1) == 1) ? HOP_READ_CLEAR : HOP_READ, rule_a);
    end
    // two rules alternating on one source, both on the other
    hot.push_back(rule_b);
    hot_percent = 100;
    pattern     = '{PAT_FULL, PAT_FULL};
    run_cycles(500);
    pattern = '{PAT_EVERY_OTHER, PAT_FULL};
    line_phase = '{0, 0};
    run_cycles(500);
    // a lane at full rate leaves no slot for host ops, so slow down first
    pattern = '{PAT_LINE, PAT_LINE};
    host_op(HOP_READ_CLEAR, rule_b);
    final_check();
  endtask

  // Random patterns on both sources, host ops, clears and scans interleaved
  task automatic test_random_mixed(input int unsigned cycles_total);
    setup_pool(12);
    clear_pool();
    hot_percent     = 60;
    miss_percent    = 15;
    host_percent    = 20;
    scan_percent    = 30;
    random_patterns = 1'b1;
    traffic_on      = 1'b1;
    host_on         = 1'b1;
    scan_on         = 1'b1;
    reset_measure();
    for (int unsigned done = 0; done < cycles_total; done += 1000) begin
      run_cycles(1000);
      // a clear of a random rule while the rest keeps running
      host_on = 1'b0;
      while (host_pending || pend_host.size() != 0) step();
      quiesce_and_clear(pool[$urandom_range(pool.size()-1)]);
      host_on = 1'b1;
    end
    report_measure("random_mixed");
    final_check();
  endtask

  // One source, keys every other cycle, all hitting one rule; host ops and
  // scans must still complete.
  task automatic test_lane_toggle();
    int unsigned rule;
    dut_sel = 1;
    setup_pool(4);
    clear_pool();
    rule = pool[1];
    hot.delete();
    hot.push_back(rule);
    hot_percent  = 100;
    miss_percent = 0;
    pattern      = '{PAT_EVERY_OTHER, PAT_IDLE};
    line_phase   = '{0, 0};
    traffic_on   = 1'b1;
    run_cycles(100);
    reset_measure();
    host_on      = 1'b1;
    host_percent = 10;
    scan_on      = 1'b1;
    scan_percent = 100;
    run_cycles(4000);
    report_measure("lane_toggle");
    check(host_lat_count > 100, $sformatf("only %0d host ops completed", host_lat_count));
    // half of every lane's slots are free, and a side op takes one in each lane
    check(scan_count > 500 && host_lat_count + scan_count > 900, $sformatf(
          "only %0d scans and %0d host ops completed", scan_count, host_lat_count));
    check(host_lat_max < 40, $sformatf("host op latency %0d", host_lat_max));
    // both lanes carry frame ops
    check(lane_frame[0] > 900 && lane_frame[1] > 900, $sformatf(
          "lane frame ops %0d %0d", lane_frame[0], lane_frame[1]));
    // every cycle from one source, reservation-free rate
    host_on = 1'b0;
    scan_on = 1'b0;
    pattern = '{PAT_FULL, PAT_IDLE};
    run_cycles(1000);
    final_check();
  endtask

  // Both sources at line rate (one op per three cycles), host reads and a
  // scan sweep; latency and lane occupancy are measured and bounded.
  task automatic test_line_rate();
    setup_pool(16);
    clear_pool();
    reset_measure();
    for (int idx = 0; idx < 8; idx++) host_op(HOP_READ, pool[idx]);
    report_measure("idle");
    check(host_lat_max < 16, $sformatf("idle host op latency %0d", host_lat_max));
    hot_percent  = 30;
    miss_percent = 0;
    pattern      = '{PAT_LINE, PAT_LINE};
    line_phase   = '{0, 1};
    traffic_on   = 1'b1;
    run_cycles(100);
    reset_measure();
    host_on      = 1'b1;
    host_percent = 5;
    scan_on      = 1'b1;
    scan_percent = 100;
    run_cycles(6000);
    report_measure("line_rate");
    check(host_lat_max < 60, $sformatf("host op latency %0d at line rate", host_lat_max));
    // a lane has 3000 slots, frames take 2000, side ops get the rest
    check(host_lat_count + scan_count > 900, $sformatf(
          "side ops %0d at line rate", host_lat_count + scan_count));
    final_check();
  endtask

  // Reset in the middle of traffic, an op in the first cycle after reset
  task automatic test_reset_mid();
    setup_pool(8);
    clear_pool();
    hot_percent     = 50;
    miss_percent    = 10;
    host_percent    = 30;
    scan_percent    = 30;
    random_patterns = 1'b1;
    traffic_on      = 1'b1;
    host_on         = 1'b1;
    scan_on         = 1'b1;
    run_cycles(700);

    // reset in the middle of traffic, held a few cycles
    traffic_on   = 1'b0;
    host_on      = 1'b0;
    scan_on      = 1'b0;
    host_pending = 1'b0;
    scan_pending = 1'b0;
    rst_n        = 1'b0;
    repeat (4) begin
      step();
      check(fop_full == 2'b11, "frame FIFOs take ops in reset");
      check(!host_ready && !scan_ready, "host or scan ready in reset");
      check(retire == 2'b00 && !host_rsp_valid && !scan_rsp_valid, "output pulse in reset");
    end
    model_reset();

    // clear in the first cycle after reset; the counter RAM keeps its
    // contents, so every rule is cleared before it is counted again
    host_pending     = 1'b1;
    host.kind        = HOP_CLEAR;
    host.rule_id     = RULE_ID_W'(pool[0]);
    blocked[pool[0]] = 1'b1;
    release_reset    = 1'b1;
    step();
    check(rst_n, "reset released");
    while (host_pending) step();
    while (pend_host.size() != 0) step();
    for (int idx = 1; idx < pool.size(); idx++) quiesce_and_clear(pool[idx]);
    check(pend_fop[0].size() == 0 && pend_fop[1].size() == 0, "retire after reset");

    traffic_on = 1'b1;
    host_on    = 1'b1;
    scan_on    = 1'b1;
    run_cycles(1500);
    final_check();
  endtask

  // The lane harness checks each write-back and each answer against its
  // shadow rows with concurrent assertions; here it runs at random.
  task automatic test_lane_sva();
    int unsigned checks_start;
    checks_start = checks;
    fv_on = 1'b1;
    run_cycles(50000);
    fv_on = 1'b0;
    run_cycles(10);
    check(checks - checks_start > 20000, $sformatf("only %0d harness checks", checks - checks_start
          ));
  endtask


  // ---------------------------------------------------------------------------
  // Side op bounds under the worst frame load
  // ---------------------------------------------------------------------------

  // A lane gives a waiting side op one slot in every HIT_RUN + 1 = 4, that is
  // one every 8 cycles. A host op offered behind SIDE_DEPTH ops in flight
  // waits for the oldest to join (at most 16 cycles), then for the 3 ops
  // ahead of it and itself (4 x 8 cycles + 1), then 8 cycles to its answer.
  localparam int unsigned SIDE_SLOT_CYCLES = 8;
  localparam int unsigned HOST_OFFER_BOUND = 16 + 4 * SIDE_SLOT_CYCLES + 1 + 8;

  // one host op at a time, as the command sequencer issues them, offered at
  // once after the previous answer; returns the worst offer-to-answer time
  task automatic host_back_to_back(input int unsigned count, output longint unsigned worst);
    worst = 0;
    for (int unsigned idx = 0; idx < count; idx++) begin
      longint unsigned offered;
      int unsigned     rule;
      rule = pick_rule();
      if (rule >= RULE_IDS) rule = pool[0];
      offered = cycle;
      host_op(($urandom_range(1) == 1) ? HOP_READ_CLEAR : HOP_READ, rule);
      if (cycle - offered > worst) worst = cycle - offered;
    end
  endtask

  // Every source offers a hit whenever it has room, scans wait in every
  // cycle and the host keeps one op in flight. Checked: host op latency,
  // the visit rate left to scans, and the hit rate left to frames.
  task automatic test_side_bound(input bit single);
    longint unsigned worst;
    longint unsigned frames;
    longint unsigned scan_only;
    longint unsigned cycles_only;
    if (single) dut_sel = 1;
    setup_pool(8);
    clear_pool();
    hot_percent  = 50;
    miss_percent = 0;
    pattern      = '{PAT_FULL, PAT_FULL};
    traffic_on   = 1'b1;
    run_cycles(50);

    // scans alone: one visit per lane slot budget
    reset_measure();
    scan_on      = 1'b1;
    scan_percent = 100;
    run_cycles(4000);
    scan_only   = scan_count;
    cycles_only = measure_cycles;
    frames      = lane_frame[0] + lane_frame[1];
    report_measure(single ? "side_bound_single scans" : "side_bound scans");
    check(scan_only * SIDE_SLOT_CYCLES + 64 >= cycles_only, $sformatf(
          "%0d visits in %0d cycles, bound one per %0d", scan_only, cycles_only, SIDE_SLOT_CYCLES));
    // hits keep three lane slots in four, a lane slot being every other cycle
    check(frames * 4 + 32 >= cycles_only * 3, $sformatf(
          "%0d hits issued in %0d cycles, below three slots in four", frames, cycles_only));

    // host ops back to back on top of the scans
    reset_measure();
    host_back_to_back(300, worst);
    $display("MEASURE %s host_offer_to_answer_max=%0d bound=%0d", single ? "side_bound_single"
             : "side_bound", worst, HOST_OFFER_BOUND);
    report_measure(single ? "side_bound_single host" : "side_bound host");
    check(worst <= HOST_OFFER_BOUND, $sformatf(
          "host op answered %0d cycles after its offer, bound %0d", worst, HOST_OFFER_BOUND));
    // the host takes at most one side op in four, so visits keep 3 in 32 cycles
    check(scan_count * SIDE_SLOT_CYCLES * 4 + 256 >= measure_cycles * 3, $sformatf(
          "%0d visits in %0d cycles with host ops back to back", scan_count, measure_cycles));
    final_check();
  endtask

  // Frame ops at the highest rate of each top with side ops saturating: the
  // frame FIFO must never refuse one. Two sources at one op per three cycles
  // (both nic ports at line rate), then one source on two cycles of three
  // (the lookup variant at the default reservation).
  task automatic test_frame_room(input bit single);
    longint unsigned worst;
    if (single) dut_sel = 1;
    setup_pool(8);
    clear_pool();
    hot_percent  = 50;
    miss_percent = 0;
    if (single) begin
      pattern    = '{PAT_TWO_OF_THREE, PAT_IDLE};
      line_phase = '{2, 0};
    end else begin
      pattern    = '{PAT_LINE, PAT_LINE};
      line_phase = '{0, 1};
    end
    traffic_on   = 1'b1;
    scan_on      = 1'b1;
    scan_percent = 100;
    run_cycles(50);
    reset_measure();
    for (int round = 0; round < 3; round++) begin
      if (!single) line_phase[1] = round;
      host_back_to_back(100, worst);
      run_cycles(500);
    end
    report_measure(single ? "frame_room_single" : "frame_room");
    $display("MEASURE %s refused=%0d,%0d", single ? "frame_room_single" : "frame_room",
             fop_refused[0], fop_refused[1]);
    check(fop_refused[0] == 0 && fop_refused[1] == 0, $sformatf(
          "frame ops refused at the highest rate: %0d and %0d", fop_refused[0], fop_refused[1]));
    check(host_lat_count >= 300 && scan_count > measure_cycles / 16, $sformatf(
          "side ops starved: %0d host ops, %0d visits in %0d cycles", host_lat_count, scan_count,
          measure_cycles));
    final_check();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    int unsigned cycles_total;
    if (!$value$plusargs("test=%s", test)) test = "random_mixed";
    if (!$value$plusargs("cycles=%d", cycles_total)) cycles_total = 20000;
    $display("tb_stats: test %s, %0d rule IDs", test, RULE_IDS);

    dut_sel = 0;
    if (test == "counter_carry") dut_sel = 2;
    count_w         = (dut_sel == 2) ? NARROW_W : 64;
    count_mask      = (count_w == 64) ? '1 : (64'd1 << count_w) - 1;
    fop_valid       = '0;
    fop             = '0;
    host_valid      = 1'b0;
    host            = '0;
    scan_valid      = 1'b0;
    scan_rule       = '0;
    traffic_on      = 1'b0;
    random_patterns = 1'b0;
    host_on         = 1'b0;
    scan_on         = 1'b0;
    host_pending    = 1'b0;
    scan_pending    = 1'b0;
    fv_on           = 1'b0;
    pattern         = '{PAT_IDLE, PAT_IDLE};
    pattern_left    = '{0, 0};
    line_phase      = '{0, 0};
    hot_percent     = 0;
    miss_percent    = 0;
    host_percent    = 0;
    scan_percent    = 0;
    rc_percent      = (test == "counter_carry") ? 1 : 50;
    next_hit_id     = 0;
    checks          = 0;
    exact_checks    = 0;
    errors          = 0;
    cycle           = 0;
    model_reset();
    reset_measure();

    release_reset = 1'b0;
    repeat (5) @(negedge clk);
    release_reset = 1'b1;
    step();

    case (test)
      "forward_b2b":   test_forward_b2b();
      "random_mixed":  test_random_mixed(cycles_total);
      "counter_carry": test_random_mixed(cycles_total);
      "lane_toggle":   test_lane_toggle();
      "line_rate":     test_line_rate();
      "reset_mid":     test_reset_mid();
      "lane_sva":      test_lane_sva();
      "side_bound":    test_side_bound(1'b0);
      "side_bound_single": test_side_bound(1'b1);
      "frame_room":    test_frame_room(1'b0);
      "frame_room_single": test_frame_room(1'b1);
      default:         fail($sformatf("unknown test %s", test));
    endcase

    $display("tb_stats: %0d exact reads", exact_checks);
    report_verdict(checks, errors);
  end

endmodule
