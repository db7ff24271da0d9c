// =============================================================================
// tb_age.sv : inv_age testbench, scanner, commands and expiry events
// =============================================================================

`timescale 1ns / 1ps

module tb_age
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
  localparam longint unsigned MAX_CYCLES = 4_000_000 + 44 * longint'(RULE_IDS);
  localparam int unsigned IDLE_MAX = 65535;
  localparam int unsigned COLLIDE_VISITS = 4;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                         ready;
  logic         [         31:0] tick;
  logic                         op_valid;
  inv_rule_op_t                 op;
  logic                         op_ready;
  logic                         op_done;
  logic                         scan_valid;
  logic         [RULE_ID_W-1:0] scan_rule;
  logic                         scan_ready;
  logic                         scan_rsp_valid;
  logic                         scan_hit;
  logic                         evt_valid;
  inv_evt_t                     evt;
  logic                         evt_ready;

  inv_age #(
      .RULE_IDS(RULE_IDS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ready_o         (ready),
      .tick_i          (tick),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .op_ready_o      (op_ready),
      .op_done_o       (op_done),
      .scan_valid_o    (scan_valid),
      .scan_rule_o     (scan_rule),
      .scan_ready_i    (scan_ready),
      .scan_rsp_valid_i(scan_rsp_valid),
      .scan_hit_i      (scan_hit),
      .evt_valid_o     (evt_valid),
      .evt_o           (evt),
      .evt_ready_i     (evt_ready)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `include "tb_checks.svh"

  // ===========================================================================
  // Reference model of the age entries, updated in visit order
  // ===========================================================================

  bit              m_active        [RULE_IDS];
  bit              m_reported      [RULE_IDS];
  int unsigned     m_timeout       [RULE_IDS];
  int unsigned     m_idle          [RULE_IDS];
  // the outcome of a command that met a visit of its rule is not known
  bit              wild            [RULE_IDS];
  bit              hit_bit         [RULE_IDS];
  longint unsigned visit_until     [RULE_IDS];
  int unsigned     visits_out      [RULE_IDS];
  int unsigned     visit_count     [RULE_IDS];
  int unsigned     expect_offer    [       $];
  int unsigned     offers;
  int unsigned     offers_taken;
  int unsigned     offers_refused;
  int unsigned     events_exact;
  int unsigned     refuse_rule_left[int unsigned];
  bit              deact_done      [RULE_IDS];
  int unsigned     offer_visit     [RULE_IDS];

  // The directed tests apply each visit and op to the model in the cycle
  // it is issued into the pipeline, so the model follows the read order.
  typedef struct {
    int unsigned rule;
    bit          hit;
  } visit_t;

  bit              directed;
  visit_t          visit_wait      [$];
  int unsigned     visit_issued    [RULE_IDS];
  // an insert or modify between a visit and its offer overrides the mark
  bit              offer_open      [RULE_IDS];
  bit              offer_rearmed   [RULE_IDS];

  // directed ops, sent back to back, the first at its place against a visit
  typedef enum {
    PLACE_ANY,
    PLACE_BEFORE_VISIT,
    PLACE_AFTER_VISIT
  } place_e;

  typedef struct {
    longint unsigned cycle;
    bit              scan;
  } issue_t;

  inv_rule_op_t    burst_ops       [$];
  inv_rule_op_t    burst_sent      [$];
  place_e          burst_place;
  bit              burst_open;
  longint unsigned burst_cycles    [$];
  int unsigned     burst_visits;

  // reads, writes and offers of the rule under test
  int unsigned     watch_rule;
  issue_t          watch_issues    [$];
  longint unsigned watch_writes    [$];
  int unsigned     watch_offers    [$];
  int unsigned     collide_cases;

  function automatic void model_reset();
    for (int unsigned rule = 0; rule < RULE_IDS; rule++) begin
      m_active[rule]      = 1'b0;
      m_reported[rule]    = 1'b0;
      m_timeout[rule]     = 0;
      m_idle[rule]        = 0;
      wild[rule]          = 1'b0;
      hit_bit[rule]       = 1'b0;
      visit_until[rule]   = 0;
      visits_out[rule]    = 0;
      visit_count[rule]   = 0;
      offer_open[rule]    = 1'b0;
      offer_rearmed[rule] = 1'b0;
    end
    expect_offer.delete();
  endfunction

  // one visit: hit clears the idle count, else it grows; an expiry is offered
  function automatic void model_visit(input int unsigned rule, input bit hit);
    if (wild[rule]) return;
    m_idle[rule] = hit ? 0 : (m_idle[rule] == IDLE_MAX) ? IDLE_MAX : m_idle[rule] + 1;
    if (m_active[rule] && !m_reported[rule] && m_timeout[rule] != 0
        && m_idle[rule] >= m_timeout[rule]) begin
      expect_offer.push_back(rule);
      offer_open[rule]    = directed;
      offer_rearmed[rule] = 1'b0;
    end
  endfunction

  function automatic void model_op(input inv_rule_op_t rule_op);
    int unsigned rule;
    rule = int'(rule_op.rule_id);
    if (offer_open[rule] && rule_op.kind != RULE_DEACTIVATE) offer_rearmed[rule] = 1'b1;
    case (rule_op.kind)
      RULE_PREP: begin
        m_active[rule]   = 1'b1;
        m_reported[rule] = 1'b0;
        m_timeout[rule]  = int'(rule_op.timeout);
        m_idle[rule]     = 0;
        wild[rule]       = 1'b0;
        deact_done[rule] = 1'b0;
      end
      RULE_TIMEOUT: begin
        m_reported[rule] = 1'b0;
        m_timeout[rule]  = int'(rule_op.timeout);
        m_idle[rule]     = 0;
      end
      default: m_active[rule] = 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Stats scan responder, answers in order after a random delay
  // ===========================================================================

  typedef struct {
    int unsigned     rule;
    longint unsigned due;
  } scan_pend_t;

  scan_pend_t      scan_pend          [$];
  int unsigned     scan_ready_percent;
  int unsigned     scan_delay_max;
  int unsigned     evt_ready_percent;
  int unsigned     scans_accepted;
  longint unsigned pass_starts        [$];
  longint unsigned pass_ends          [$];
  bit              pass_active_prev;
  int unsigned     last_rsp_rule;
  longint unsigned last_rsp_cycle;
  int unsigned     next_scan_rule;

  function automatic void scan_drive();
    scan_ready     = $urandom_range(99) < scan_ready_percent;
    scan_rsp_valid = 1'b0;
    scan_hit       = 1'bx;
    if (scan_pend.size() != 0 && scan_pend[0].due <= cycle) begin
      scan_rsp_valid = 1'b1;
      scan_hit       = hit_bit[scan_pend[0].rule];
    end
  endfunction

  function automatic void scan_sample();
    if (scan_rsp_valid) begin
      scan_pend_t entry;
      entry = scan_pend.pop_front();
      // the stats unit returns the hit bit and clears it
      hit_bit[entry.rule] = 1'b0;
      visit_count[entry.rule]++;
      if (directed) visit_wait.push_back('{rule: entry.rule, hit: scan_hit});
      else model_visit(entry.rule, scan_hit);
      last_rsp_rule  = entry.rule;
      last_rsp_cycle = cycle;
      visits_out[entry.rule]--;
      visit_until[entry.rule] = cycle + 32;
    end
    // Pass starts are taken from the pass flag inside the block, because
    // the first request of a pass can wait for room behind the last pass.
    if (u_dut.pass_active_q && !pass_active_prev) pass_starts.push_back(cycle);
    pass_active_prev = u_dut.pass_active_q;
    if (scan_valid && scan_ready) begin
      longint unsigned due;
      check(int'(scan_rule) == next_scan_rule, $sformatf(
            "scan of rule %0d, expected %0d", scan_rule, next_scan_rule));
      next_scan_rule = (next_scan_rule == RULE_IDS - 1) ? 0 : next_scan_rule + 1;
      if (next_scan_rule == 0) pass_ends.push_back(cycle);
      due = cycle + 1 + $urandom_range(scan_delay_max);
      if (scan_pend.size() != 0 && scan_pend[$].due > due) due = scan_pend[$].due;
      scan_pend.push_back('{rule: int'(scan_rule), due: due});
      visits_out[scan_rule]++;
      scans_accepted++;
    end
  endfunction

  // ===========================================================================
  // Event sink: an offer is taken or refused in its cycle
  // ===========================================================================

  function automatic void evt_drive();
    evt_ready = $urandom_range(99) < evt_ready_percent;
  endfunction

  function automatic void evt_sample();
    int unsigned rule;
    if (!evt_valid) return;
    rule = int'(evt.rule_id);
    offers++;
    offer_visit[rule] = visit_count[rule];
    if (directed && rule == watch_rule) watch_offers.push_back(visit_issued[rule]);
    check(evt.kind == EVT_EXPIRY && evt.info == 32'h0, "event kind or info");
    check(rule < RULE_IDS, "event rule in range");
    check(!deact_done[rule], $sformatf("expiry of rule %0d after its deactivation", rule));
    if (!wild[rule]) begin
      if (expect_offer.size() == 0) begin
        fail($sformatf("unexpected expiry offer for rule %0d", rule));
      end else begin
        int unsigned want;
        want = expect_offer.pop_front();
        check(want == rule, $sformatf("expiry offer for rule %0d, expected %0d", rule, want));
        events_exact++;
      end
    end
    if (evt_ready) begin
      offers_taken++;
      if (!offer_rearmed[rule]) m_reported[rule] = 1'b1;
    end else begin
      offers_refused++;
    end
    offer_open[rule]    = 1'b0;
    offer_rearmed[rule] = 1'b0;
  endfunction

  // ===========================================================================
  // Command ops, held until taken
  // ===========================================================================

  bit           op_pending;
  bit           op_taken;
  bit           op_race;
  inv_rule_op_t op_cur;
  int unsigned  ops_done;

  function automatic void op_drive();
    if (burst_ops.size() != 0) begin
      if (!burst_open) burst_open = place_open(burst_ops[0]);
      op_valid = burst_open;
      op       = burst_ops[0];
    end else begin
      op_valid = op_pending && !op_taken;
      op       = op_cur;
    end
  endfunction

  // The op enters the age pipeline when it is taken, ahead of every visit
  // answered later, so the model applies it then. A visit of the rule still
  // in flight, or answered in the last 32 cycles, may come before or after.
  function automatic void op_sample();
    int unsigned rule;
    if (directed) begin
      burst_sample();
      return;
    end
    rule = int'(op_cur.rule_id);
    if (op_valid && op_ready) begin
      op_taken = 1'b1;
      op_race  = (visits_out[rule] != 0) || (cycle <= visit_until[rule]);
      // any insert may make the rule active again
      if (op_cur.kind == RULE_PREP) deact_done[rule] = 1'b0;
      // An expiry predicted from a visit that the op may overtake may not
      // come, so it is no longer expected.
      if (op_race) begin
        wild[rule] = 1'b1;
        for (int idx = expect_offer.size() - 1; idx >= 0; idx--) begin
          if (expect_offer[idx] == rule) expect_offer.delete(idx);
        end
      end else begin
        model_op(op_cur);
      end
    end
    if (op_done) begin
      check(op_pending && op_taken, "op done without an op");
      op_pending = 1'b0;
      ops_done++;
      // after a deactivation the rule is inactive for certain, whatever the
      // order with a visit was, and raises nothing more
      if (op_cur.kind == RULE_DEACTIVATE) begin
        m_active[rule]   = 1'b0;
        wild[rule]       = 1'b0;
        deact_done[rule] = 1'b1;
        for (int idx = expect_offer.size() - 1; idx >= 0; idx--) begin
          if (expect_offer[idx] == rule) expect_offer.delete(idx);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Directed ops and the pipeline probe
  // ===========================================================================

  function automatic inv_rule_op_t make_op(input inv_rule_op_e kind, input int unsigned rule,
                                           input int unsigned timeout);
    inv_rule_op_t rule_op;
    rule_op.kind    = kind;
    rule_op.rule_id = RULE_ID_W'(rule);
    rule_op.timeout = TIMEOUT_W'(timeout);
    return rule_op;
  endfunction

  // Evaluated after the clock edge, from the registers of the block. Before
  // a visit: the visit of the rule would be issued in this slot, so the op
  // takes the slot and the visit the next one. After a visit: the visit was
  // issued one cycle ago, so the op takes the next slot.
  function automatic bit place_open(input inv_rule_op_t rule_op);
    case (burst_place)
      PLACE_BEFORE_VISIT:
      return u_dut.issue_slot && u_dut.rule_head_valid && u_dut.hit_head_valid
          && 32'(u_dut.rule_head) == 32'(rule_op.rule_id);
      PLACE_AFTER_VISIT:
      return u_dut.p1_valid_q && u_dut.p1_op_q.scan
          && 32'(u_dut.p1_op_q.rule) == 32'(rule_op.rule_id);
      default: return 1'b1;
    endcase
  endfunction

  function automatic void burst_sample();
    if (op_valid && op_ready) begin
      inv_rule_op_t rule_op;
      rule_op = burst_ops.pop_front();
      if (burst_ops.size() == 0) burst_open = 1'b0;
      if (burst_cycles.size() == 0) burst_visits = visit_issued[rule_op.rule_id];
      burst_cycles.push_back(cycle);
      burst_sent.push_back(rule_op);
      model_op(rule_op);
    end
    if (op_done) begin
      check(burst_sent.size() != 0, "op done without an op");
      if (burst_sent.size() != 0) begin
        inv_rule_op_t rule_op;
        rule_op = burst_sent.pop_front();
        ops_done++;
        if (rule_op.kind == RULE_DEACTIVATE) deact_done[rule_op.rule_id] = 1'b1;
      end
    end
  endfunction

  // visits enter the model in issue order, behind or ahead of the ops
  function automatic void issue_probe();
    if (u_dut.scan_issue) begin
      if (visit_wait.size() == 0) begin
        fail("visit issued before its answer");
      end else begin
        visit_t visit;
        visit = visit_wait.pop_front();
        check(visit.rule == 32'(u_dut.rule_head) && visit.hit == u_dut.hit_head, $sformatf(
              "visit of rule %0d issued, answer of rule %0d expected", u_dut.rule_head, visit.rule
              ));
        model_visit(visit.rule, visit.hit);
        visit_issued[visit.rule]++;
      end
    end
    if (u_dut.issue_valid && 32'(u_dut.issue_op.rule) == watch_rule) begin
      watch_issues.push_back('{cycle: cycle, scan: u_dut.issue_op.scan});
    end
    if (u_dut.p3_valid_q && 32'(u_dut.p3_rule_q) == watch_rule) watch_writes.push_back(cycle);
  endfunction


  // ===========================================================================
  // Age and counter units together under the worst frame load
  // ===========================================================================

  // Pair 0 has two frame sources (the nic), pair 1 one (the lookup variant).
  // Every source offers a hit in every cycle it has room, and the host keeps
  // one counter read in flight, as the command sequencer does.
  localparam longint unsigned PASS_BOUND = 11 * longint'(RULE_IDS);
  // offer to answer of a host op behind SIDE_DEPTH side ops, each lane
  // giving a waiting side op one slot in four (one every 8 cycles)
  localparam longint unsigned HOST_OP_BOUND = 16 + 4 * 8 + 1 + 8;

  bit          load_on;
  logic [31:0] load_tick;

  for (genvar pair = 0; pair < 2; pair++) begin : g_load
    localparam int unsigned SRCS = (pair == 0) ? 2 : 1;

    logic     [     SRCS-1:0] fop_valid;
    inv_fop_t [     SRCS-1:0] fop;
    logic     [     SRCS-1:0] fop_full;
    logic     [     SRCS-1:0] retire;
    logic                     host_valid;
    inv_hop_t                 host;
    logic                     host_ready;
    logic                     host_rsp_valid;
    logic     [         63:0] host_packets;
    logic     [         63:0] host_bytes;
    logic                     scan_valid;
    logic     [RULE_ID_W-1:0] scan_rule;
    logic                     scan_ready;
    logic                     scan_rsp_valid;
    logic                     scan_hit;
    logic                     age_ready;
    logic                     op_ready;
    logic                     op_done;
    logic                     evt_valid;
    inv_evt_t                 evt;
    logic     [RULE_ID_W-1:0] hit_rule_q;

    // measurements
    longint unsigned          tick_cycle;
    bit                       in_pass;
    longint unsigned          pass_max;
    int unsigned              passes;
    int unsigned              skips;
    longint unsigned          host_offered;
    bit                       host_busy;
    longint unsigned          host_worst;
    int unsigned              host_ops;

    inv_stats #(
        .RULE_IDS(RULE_IDS),
        .NUM_SRCS(SRCS)
    ) u_stats (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .fop_valid_i     (fop_valid),
        .fop_i           (fop),
        .fop_full_o      (fop_full),
        .retire_o        (retire),
        .host_valid_i    (host_valid),
        .host_i          (host),
        .host_ready_o    (host_ready),
        .host_rsp_valid_o(host_rsp_valid),
        .host_packets_o  (host_packets),
        .host_bytes_o    (host_bytes),
        .scan_valid_i    (scan_valid),
        .scan_rule_i     (scan_rule),
        .scan_ready_o    (scan_ready),
        .scan_rsp_valid_o(scan_rsp_valid),
        .scan_hit_o      (scan_hit)
    );

    inv_age #(
        .RULE_IDS(RULE_IDS)
    ) u_age (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .ready_o         (age_ready),
        .tick_i          (load_tick),
        .op_valid_i      (1'b0),
        .op_i            ('0),
        .op_ready_o      (op_ready),
        .op_done_o       (op_done),
        .scan_valid_o    (scan_valid),
        .scan_rule_o     (scan_rule),
        .scan_ready_i    (scan_ready),
        .scan_rsp_valid_i(scan_rsp_valid),
        .scan_hit_i      (scan_hit),
        .evt_valid_o     (evt_valid),
        .evt_o           (evt),
        .evt_ready_i     (1'b1)
    );

    // hits walk the rule space with an odd stride
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_rule_q <= '0;
      end else begin
        hit_rule_q <= RULE_ID_W'((32'(hit_rule_q) + 97) % RULE_IDS);
      end
    end

    always_comb begin
      for (int src = 0; src < int'(SRCS); src++) begin
        fop_valid[src]     = load_on && !fop_full[src];
        fop[src].kind      = FOP_HIT;
        fop[src].rule_id   = RULE_ID_W'((32'(hit_rule_q) + 32'(src)) % RULE_IDS);
        fop[src].bytes     = LEN_W'(60 + src);
      end
    end

    // one host op in flight, the next offered when the last is answered
    always @(posedge clk) begin
      if (!rst_n || !load_on) begin
        host_valid <= 1'b0;
        host_busy  <= 1'b0;
      end else if (!host_busy) begin
        host_valid   <= 1'b1;
        host_busy    <= 1'b1;
        host.kind    <= ($urandom_range(1) == 1) ? HOP_READ_CLEAR : HOP_READ;
        host.rule_id <= RULE_ID_W'($urandom_range(RULE_IDS - 1));
        host_offered <= cycle;
      end else begin
        if (host_valid && host_ready) host_valid <= 1'b0;
        if (host_rsp_valid) begin
          host_busy <= 1'b0;
          host_ops++;
          if (cycle - host_offered > host_worst) host_worst = cycle - host_offered;
        end
      end
    end

    // a pass runs from its tick to the write stage of its last visit
    always @(posedge clk) begin
      if (rst_n && load_on) begin
        if (u_age.tick) begin
          if (u_age.pass_active_q) begin
            skips++;
          end else begin
            tick_cycle = cycle;
            in_pass    = 1'b1;
          end
        end
        if (in_pass && u_age.p3_valid_q && u_age.p3_scan_q
            && 32'(u_age.p3_rule_q) == RULE_IDS - 1) begin
          in_pass = 1'b0;
          passes++;
          if (cycle - tick_cycle > pass_max) pass_max = cycle - tick_cycle;
        end
      end
    end

    initial begin
      in_pass    = 1'b0;
      pass_max   = 0;
      passes     = 0;
      skips      = 0;
      host_worst = 0;
      host_ops   = 0;
    end
  end

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  `include "tb_cycles.svh"

  int unsigned hit_percent;

  always begin
    start_cycle();
    scan_drive();
    evt_drive();
    op_drive();
    #1;
    if (rst_n) begin
      // frames hit rules at random
      if (hit_percent != 0 && $urandom_range(99) < hit_percent) begin
        hit_bit[$urandom_range(RULE_IDS-1)] = 1'b1;
      end
      scan_sample();
      evt_sample();
      op_sample();
      if (directed) issue_probe();
      if (!ready) begin
        check(!op_ready && !scan_valid && !evt_valid && !op_done, "activity before the sweep ended");
      end
    end
    end_cycle();
  end

  task automatic rule_op(input inv_rule_op_e kind, input int unsigned rule,
                         input int unsigned timeout);
    while (op_pending) step();
    op_cur.kind    = kind;
    op_cur.rule_id = RULE_ID_W'(rule);
    op_cur.timeout = TIMEOUT_W'(timeout);
    op_taken       = 1'b0;
    op_pending     = 1'b1;
    while (op_pending) step();
  endtask

  // waits until the scanner stops and every visit has been answered
  task automatic wait_passes_end();
    while (scan_valid || scan_pend.size() != 0 || next_scan_rule != 0) step();
    run_cycles(20);
  endtask

  task automatic wait_passes(input int unsigned count);
    int unsigned target;
    target = pass_ends.size() + count;
    while (pass_ends.size() < target) step();
  endtask

  function automatic void final_checks();
    check(expect_offer.size() == 0, $sformatf(
          "%0d expected expiry offers never came", expect_offer.size()));
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // the sweep ends in time, and every row is inactive afterwards
  task automatic test_init_sweep();
    longint unsigned start;
    start = cycle;
    while (!ready) step();
    check(cycle - start <= RULE_IDS + 64, $sformatf("sweep took %0d cycles", cycle - start));
    $display("MEASURE sweep_cycles=%0d", cycle - start);
    tick = 1;
    scan_ready_percent = 100;
    evt_ready_percent = 100;
    wait_passes(2);
    tick = 0;
    wait_passes_end();
    check(offers == 0, $sformatf("%0d expiry offers from rows that were never armed", offers));
    check(scans_accepted == 2 * RULE_IDS, $sformatf("%0d scans", scans_accepted));
    $display("MEASURE pass_cycles=%0d", pass_ends[1] - pass_ends[0]);
    check(pass_ends[1] - pass_ends[0] >= RULE_IDS, "a pass faster than one visit a cycle");
  endtask

  // timeouts 0 to 5, no hits, then hits, reported once, re-armed
  task automatic test_expiry_basic();
    while (!ready) step();
    scan_ready_percent = 70;
    scan_delay_max     = 6;
    evt_ready_percent  = 100;
    for (int rule = 0; rule < 6; rule++) rule_op(RULE_PREP, rule, rule);
    rule_op(RULE_PREP, 7, 3);
    rule_op(RULE_PREP, 8, 3);
    tick = 1;
    // a hit on every pass keeps rule 8 idle-free
    for (int pass = 0; pass < 8; pass++) begin
      hit_bit[8] = 1'b1;
      wait_passes(1);
    end
    tick = 0;
    wait_passes_end();
    for (int rule = 1; rule < 6; rule++)
      check(m_reported[rule], $sformatf("rule %0d not reported", rule));
    check(!m_reported[0] && !m_reported[8], "rule with timeout 0 or with hits reported");
    // a new timeout re-arms, a deactivated rule stays silent
    rule_op(RULE_TIMEOUT, 2, 4);
    rule_op(RULE_DEACTIVATE, 7, 0);
    rule_op(RULE_DEACTIVATE, 3, 0);
    rule_op(RULE_PREP, 3, 1);
    tick = 3;
    wait_passes(6);
    tick = 0;
    wait_passes_end();
    check(m_reported[2] && m_reported[3], "re-armed rules not reported again");
    final_checks();
    check(events_exact >= 8, $sformatf("only %0d exact events", events_exact));
  endtask

  // a full event queue refuses offers, which come again on the next pass
  task automatic test_evt_backpressure();
    while (!ready) step();
    scan_ready_percent = 80;
    scan_delay_max     = 8;
    evt_ready_percent  = 20;
    hit_percent        = 5;
    for (int rule = 0; rule < RULE_IDS; rule++) rule_op(RULE_PREP, rule, $urandom_range(4));
    tick = 1;
    wait_passes(60);
    evt_ready_percent = 100;
    hit_percent       = 0;
    wait_passes(8);
    tick = 0;
    wait_passes_end();
    final_checks();
    check(offers_refused > 20, $sformatf("only %0d refused offers", offers_refused));
    for (int rule = 0; rule < RULE_IDS; rule++) begin
      check(m_timeout[rule] == 0 || m_reported[rule], $sformatf("rule %0d never reported", rule));
    end
    $display("tb_age: %0d offers, %0d refused, %0d exact", offers, offers_refused, events_exact);
  endtask

  // commands at random times against back-to-back passes
  task automatic test_cmd_race(input int unsigned count);
    while (!ready) step();
    scan_ready_percent = 60;
    scan_delay_max     = 10;
    evt_ready_percent  = 70;
    hit_percent        = 10;
    // passes take about a third of the time, so ops meet visits in part
    tick               = 6 * SMALL_RULE_IDS;
    for (int idx = 0; idx < count; idx++) begin
      int unsigned roll;
      int unsigned rule;
      roll = $urandom_range(99);
      rule = $urandom_range(RULE_IDS - 1);
      run_cycles($urandom_range(60));
      if (roll < 45) rule_op(RULE_PREP, rule, $urandom_range(6));
      else if (roll < 70) rule_op(RULE_TIMEOUT, rule, $urandom_range(6));
      else rule_op(RULE_DEACTIVATE, rule, 0);
    end
    hit_percent = 0;
    wait_passes(4);
    tick = 0;
    wait_passes_end();
    final_checks();
    $display("tb_age: %0d ops, %0d offers, %0d exact", ops_done, offers, events_exact);
    check(events_exact > 20, $sformatf("only %0d exact events", events_exact));
  endtask

  // ticks during a pass are skipped; passes start on the tick grid
  task automatic test_tick_skip();
    longint unsigned period;
    while (!ready) step();
    scan_ready_percent = 100;
    scan_delay_max     = 1;
    evt_ready_percent  = 100;
    rule_op(RULE_PREP, 1, 2);
    foreach (period_list[idx]) begin
      period = period_list[idx];
      pass_starts.delete();
      pass_ends.delete();
      tick = 32'(period);
      wait_passes(6);
      tick = 0;
      wait_passes_end();
      check(pass_starts.size() == 6, $sformatf("%0d pass starts", pass_starts.size()));
      for (int pass = 1; pass < pass_starts.size(); pass++) begin
        longint unsigned gap;
        gap = pass_starts[pass] - pass_starts[pass-1];
        check(gap % period == 0, $sformatf("pass start %0d off the tick grid", pass));
        // the first tick after the previous pass sent its last request
        check(
            pass_starts[pass] > pass_ends[pass - 1]
              && pass_starts[pass] - pass_ends[pass - 1] <= period + 1,
            $sformatf(
            "pass %0d started %0d cycles after the previous one ended",
            pass,
            pass_starts[pass] - pass_ends[pass-1]
            ));
      end
      $display("MEASURE tick=%0d pass_gap=%0d", period, pass_starts[1] - pass_starts[0]);
    end
    // AGE_TICK = 0 lets the running pass finish and starts no other
    tick = 5;
    wait_passes(1);
    tick = 0;
    run_cycles(10);
    begin
      int unsigned ends;
      ends = pass_ends.size();
      run_cycles(20 * RULE_IDS);
      check(pass_ends.size() <= ends + 1 && !scan_valid, "passes go on with AGE_TICK = 0");
    end
    final_checks();
  endtask

  // An op is issued right after a visit of its rule was answered, so the
  // op and the visit meet in the pipeline. The outcome must be that of one
  // of the two orders: the visit never writes back a row older than the op.
  task automatic test_forward_race(input int unsigned rounds);
    while (!ready) step();
    scan_ready_percent = 30;
    scan_delay_max     = 2;
    evt_ready_percent  = 100;
    for (int round = 0; round < rounds; round++) begin
      int unsigned rule;
      int unsigned kind;
      int unsigned first;
      rule = $urandom_range(RULE_IDS - 1);
      kind = round % 3;
      tick = 0;
      wait_passes_end();
      // set the rule up, away from any visit
      case (kind)
        0: rule_op(RULE_DEACTIVATE, rule, 0);
        1: rule_op(RULE_PREP, rule, 3);
        default: begin
          rule_op(RULE_PREP, rule, 1);
          tick = 1;
          wait_passes(2);
          tick = 0;
          wait_passes_end();
          check(m_reported[rule], "rule not reported before its re-arm");
        end
      endcase
      offer_visit[rule] = 0;
      tick = 1;
      if (kind == 1) begin
        // let the idle count reach 1 or 2 before the deactivation
        while (visit_count[rule] == 0 || m_idle[rule] == 0) step();
      end
      while (!(last_rsp_rule == rule && last_rsp_cycle == cycle - 1)) step();
      first = visit_count[rule];
      case (kind)
        0: rule_op(RULE_PREP, rule, 2);
        1: rule_op(RULE_DEACTIVATE, rule, 0);
        default: rule_op(RULE_TIMEOUT, rule, 2);
      endcase
      check(op_race, "op did not meet the visit");
      while (visit_count[rule] < first + 4) step();
      run_cycles(40);
      if (kind == 1) begin
        check(offer_visit[rule] == 0, $sformatf("rule %0d expired after its deactivation", rule));
      end else begin
        // the visit answered just before the op may count or not
        check(offer_visit[rule] == first + 1 || offer_visit[rule] == first + 2, $sformatf(
              "rule %0d (kind %0d) offered at visit %0d, op after visit %0d",
              rule,
              kind,
              offer_visit[rule],
              first
              ));
      end
      tick = 0;
      wait_passes_end();
      rule_op(RULE_DEACTIVATE, rule, 0);
    end
    final_checks();
  endtask

  longint unsigned period_list[3] = '{3 * SMALL_RULE_IDS, SMALL_RULE_IDS / 2, 7};

  // the idle count saturates at 65535 and keeps offering while refused
  task automatic test_idle_saturate();
    while (!ready) step();
    scan_ready_percent = 100;
    scan_delay_max     = 1;
    evt_ready_percent  = 100;
    rule_op(RULE_PREP, 4, IDLE_MAX);
    rule_op(RULE_PREP, 5, 0);
    tick = 1;
    while (visit_count[4] < IDLE_MAX - 2) step();
    check(offers == 0, "offer before the timeout");
    // refuse the first two offers of rule 4
    evt_ready_percent = 0;
    while (visit_count[4] < IDLE_MAX + 1) step();
    run_cycles(30);
    check(offers == 2 && offers_taken == 0, $sformatf("%0d offers while refusing", offers));
    evt_ready_percent = 100;
    while (visit_count[4] < IDLE_MAX + 3) step();
    tick = 0;
    wait_passes_end();
    check(offers == 3 && offers_taken == 1, $sformatf("%0d offers, %0d taken", offers, offers_taken
          ));
    check(m_idle[4] == IDLE_MAX, "model idle count");
    final_checks();
  endtask

  // reset in the middle of passes and ops; the sweep runs again
  task automatic test_reset_mid();
    while (!ready) step();
    scan_ready_percent = 70;
    scan_delay_max     = 6;
    evt_ready_percent  = 100;
    for (int rule = 0; rule < RULE_IDS; rule++) rule_op(RULE_PREP, rule, 1 + (rule % 3));
    tick = 1;
    run_cycles(3 * RULE_IDS);
    op_cur     = '{kind: RULE_PREP, rule_id: 18'd2, timeout: 16'd1};
    op_taken   = 1'b0;
    op_pending = 1'b1;
    step();
    rst_n = 1'b0;
    repeat (3) begin
      step();
      check(!ready && !op_ready && !scan_valid && !evt_valid && !op_done, "activity in reset");
    end
    // the testbench side resets with the block
    model_reset();
    scan_pend.delete();
    next_scan_rule = 0;
    op_pending     = 1'b0;
    foreach (deact_done[rule]) deact_done[rule] = 1'b0;
    // an op offered in the first cycle after reset waits for the sweep
    op_cur        = '{kind: RULE_PREP, rule_id: 18'd3, timeout: 16'd2};
    op_taken      = 1'b0;
    op_pending    = 1'b1;
    release_reset = 1'b1;
    begin
      longint unsigned start;
      start = cycle;
      while (op_pending) step();
      check(cycle - start >= RULE_IDS, "op taken before the sweep ended");
    end
    // every rule but 3 is inactive again, so only rule 3 expires
    offers       = 0;
    offers_taken = 0;
    wait_passes(4);
    tick = 0;
    wait_passes_end();
    check(offers == 1 && m_reported[3], $sformatf("%0d offers after reset", offers));
    final_checks();
  endtask


  // ops of the directed tests, all taken through the directed driver
  task automatic send_ops(input place_e place, input inv_rule_op_t ops[$]);
    burst_place = place;
    burst_cycles.delete();
    foreach (ops[idx]) burst_ops.push_back(ops[idx]);
    while (burst_ops.size() != 0 || burst_sent.size() != 0) step();
  endtask

  // Placed right behind a visit of its rule, so the next visit of the rule
  // is a pass away.
  task automatic setup_op(input inv_rule_op_e kind, input int unsigned rule,
                          input int unsigned timeout);
    inv_rule_op_t ops[$];
    ops.push_back(make_op(kind, rule, timeout));
    send_ops(PLACE_AFTER_VISIT, ops);
  endtask

  task automatic wait_visits(input int unsigned rule, input int unsigned count);
    int unsigned target;
    target = visit_issued[rule] + count;
    while (visit_issued[rule] < target) step();
    run_cycles(4);
  endtask

  // The ops meet a visit of their rule, or each other, in consecutive read
  // slots. Bit n of the expected mask is an offer at visit n, counted from
  // the visit that met the op, or from the last visit before two ops.
  task automatic collide_case(input string name, input place_e place, input inv_rule_op_t ops[$],
                              input bit [COLLIDE_VISITS-1:0] expect_mask);
    int unsigned             rule;
    int unsigned             base;
    longint unsigned         first;
    longint unsigned         second;
    bit                      first_scan;
    bit                      second_scan;
    bit                      found;
    longint unsigned         first_write;
    bit [COLLIDE_VISITS-1:0] seen_mask;

    rule       = int'(ops[0].rule_id);
    watch_rule = rule;
    watch_issues.delete();
    watch_writes.delete();
    watch_offers.delete();
    send_ops(place, ops);

    // reads of the two updates
    case (place)
      PLACE_BEFORE_VISIT: begin
        first       = burst_cycles[0];
        second      = first + 2;
        first_scan  = 1'b0;
        second_scan = 1'b1;
        base        = burst_visits + 1;
      end
      PLACE_AFTER_VISIT: begin
        second      = burst_cycles[0];
        first       = second - 2;
        first_scan  = 1'b1;
        second_scan = 1'b0;
        base        = burst_visits;
      end
      default: begin
        first       = burst_cycles[0];
        second      = burst_cycles[1];
        first_scan  = 1'b0;
        second_scan = 1'b0;
        base        = burst_visits;
      end
    endcase
    found = 1'b0;
    for (int idx = 0; idx + 1 < watch_issues.size(); idx++) begin
      if (watch_issues[idx].cycle == first && watch_issues[idx].scan == first_scan
          && watch_issues[idx+1].cycle == second && watch_issues[idx+1].scan == second_scan) begin
        found = 1'b1;
      end
    end
    check(found && second == first + 2, $sformatf(
          "%s: rule %0d not read in consecutive slots (cycles %0d and %0d)",
          name,
          rule,
          first,
          second
          ));

    // The first update is written after the second read, so only the
    // forward carries it into the second.
    first_write = 0;
    foreach (watch_writes[idx]) begin
      if (first_write == 0 && watch_writes[idx] > first) first_write = watch_writes[idx];
    end
    check(first_write > second, $sformatf(
          "%s: rule %0d written in cycle %0d, before its second read in cycle %0d",
          name,
          rule,
          first_write,
          second
          ));

    // offers over the next visits
    while (visit_issued[rule] < base + COLLIDE_VISITS - 1) step();
    run_cycles(4);
    seen_mask = '0;
    foreach (watch_offers[idx]) begin
      if (watch_offers[idx] < base || watch_offers[idx] >= base + COLLIDE_VISITS) begin
        fail($sformatf("%s: rule %0d offered at visit %0d, outside visits %0d to %0d", name, rule,
                       watch_offers[idx], base, base + COLLIDE_VISITS - 1));
      end else begin
        seen_mask[watch_offers[idx]-base] = 1'b1;
      end
    end
    check(seen_mask == expect_mask && watch_offers.size() == $countones(expect_mask), $sformatf(
          "%s: rule %0d offered at visits %b from visit %0d, expected %b",
          name,
          rule,
          seen_mask,
          base,
          expect_mask
          ));
    collide_cases++;
  endtask

  // Every pair of updates of one rule that can take consecutive read slots:
  // an op ahead of a visit, a visit ahead of an op, and two ops. Passes run
  // back to back throughout and every offer is taken.
  task automatic test_slot_collide(input int unsigned rounds);
    inv_rule_op_t ops[$];
    int unsigned  rule;
    while (!ready) step();
    directed           = 1'b1;
    scan_ready_percent = 70;
    scan_delay_max     = 4;
    evt_ready_percent  = 100;
    tick               = 1;
    for (int round = 0; round < rounds; round++) begin
      // visit behind an insert with timeout 2 counts as the first idle visit
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_DEACTIVATE, rule, 0);
      ops = {make_op(RULE_PREP, rule, 2)};
      collide_case("visit behind insert", PLACE_BEFORE_VISIT, ops, 4'b0010);

      // visit behind a deactivation finds the rule inactive
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_PREP, rule, 2);
      wait_visits(rule, 1);
      ops = {make_op(RULE_DEACTIVATE, rule, 0)};
      collide_case("visit behind deactivation", PLACE_BEFORE_VISIT, ops, 4'b0000);

      // visit behind a modify of a reported rule finds it re-armed
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_PREP, rule, 1);
      wait_visits(rule, 1);
      ops = {make_op(RULE_TIMEOUT, rule, 1)};
      collide_case("visit behind modify", PLACE_BEFORE_VISIT, ops, 4'b0001);

      // insert behind a visit that expires the rule
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_PREP, rule, 1);
      ops = {make_op(RULE_PREP, rule, 2)};
      collide_case("insert behind visit", PLACE_AFTER_VISIT, ops, 4'b0101);

      // deactivation behind a visit that expires the rule
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_PREP, rule, 1);
      ops = {make_op(RULE_DEACTIVATE, rule, 0)};
      collide_case("deactivation behind visit", PLACE_AFTER_VISIT, ops, 4'b0001);

      // modify behind a visit whose offer marks the rule reported
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_PREP, rule, 1);
      ops = {make_op(RULE_TIMEOUT, rule, 1)};
      collide_case("modify behind visit", PLACE_AFTER_VISIT, ops, 4'b0011);

      // modify behind an insert keeps the rule active
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_DEACTIVATE, rule, 0);
      ops = {make_op(RULE_PREP, rule, 2), make_op(RULE_TIMEOUT, rule, 1)};
      collide_case("modify behind insert", PLACE_ANY, ops, 4'b0010);

      // modify behind a deactivation leaves the rule inactive
      rule = $urandom_range(RULE_IDS - 1);
      setup_op(RULE_PREP, rule, 3);
      ops = {make_op(RULE_DEACTIVATE, rule, 0), make_op(RULE_TIMEOUT, rule, 1)};
      collide_case("modify behind deactivation", PLACE_ANY, ops, 4'b0000);
    end
    tick = 0;
    wait_passes_end();
    check(visit_wait.size() == 0, $sformatf("%0d answered visits never issued", visit_wait.size()));
    check(collide_cases == 8 * rounds, $sformatf("%0d collision cases run", collide_cases));
    final_checks();
    $display("tb_age: %0d collision cases, %0d offers, %0d exact", collide_cases, offers,
             events_exact);
  endtask

  // Passes of both pairs under the worst frame load with the tick at the
  // pass bound: no tick is skipped, every pass ends within the bound, and
  // host reads are answered within theirs.
  task automatic test_pass_load(input int unsigned count);
    while (!g_load[0].age_ready || !g_load[1].age_ready) step();
    load_tick = 32'(PASS_BOUND);
    load_on   = 1'b1;
    while (g_load[0].passes < count || g_load[1].passes < count) step();
    load_on   = 1'b0;
    load_tick = 0;
    run_cycles(100);
    $display("MEASURE pass_load rule_ids=%0d bound=%0d nic_pass_max=%0d lookup_pass_max=%0d",
             RULE_IDS, PASS_BOUND, g_load[0].pass_max, g_load[1].pass_max);
    $display("MEASURE pass_load host_bound=%0d nic_host_max=%0d lookup_host_max=%0d ops=%0d,%0d",
             HOST_OP_BOUND, g_load[0].host_worst, g_load[1].host_worst, g_load[0].host_ops,
             g_load[1].host_ops);
    check(g_load[0].passes >= count && g_load[1].passes >= count, "passes measured");
    check(g_load[0].pass_max <= PASS_BOUND, $sformatf(
          "two-source pass took %0d cycles, bound %0d", g_load[0].pass_max, PASS_BOUND));
    check(g_load[1].pass_max <= PASS_BOUND, $sformatf(
          "one-source pass took %0d cycles, bound %0d", g_load[1].pass_max, PASS_BOUND));
    check(g_load[0].skips == 0 && g_load[1].skips == 0, $sformatf(
          "ticks skipped at the pass bound: %0d and %0d", g_load[0].skips, g_load[1].skips));
    check(g_load[0].host_worst <= HOST_OP_BOUND && g_load[1].host_worst <= HOST_OP_BOUND,
          $sformatf("host op answered after %0d and %0d cycles, bound %0d",
                    g_load[0].host_worst, g_load[1].host_worst, HOST_OP_BOUND));
    check(g_load[0].host_ops > 100 && g_load[1].host_ops > 100, "host ops answered under load");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "expiry_basic";
    $display("tb_age: test %s, %0d rule IDs", test, RULE_IDS);

    tick               = 0;
    load_on            = 1'b0;
    load_tick          = 0;
    op_pending         = 1'b0;
    op_taken           = 1'b0;
    op_race            = 1'b0;
    op_cur             = '0;
    scan_ready_percent = 80;
    scan_delay_max     = 6;
    evt_ready_percent  = 100;
    hit_percent        = 0;
    offers             = 0;
    offers_taken       = 0;
    offers_refused     = 0;
    events_exact       = 0;
    scans_accepted     = 0;
    ops_done           = 0;
    pass_active_prev   = 1'b0;
    next_scan_rule     = 0;
    checks             = 0;
    errors             = 0;
    cycle              = 0;
    release_reset      = 1'b0;
    model_reset();
    foreach (deact_done[rule]) deact_done[rule] = 1'b0;
    foreach (offer_visit[rule]) offer_visit[rule] = 0;
    last_rsp_rule  = RULE_IDS;
    last_rsp_cycle = 0;
    directed       = 1'b0;
    burst_open     = 1'b0;
    burst_place    = PLACE_ANY;
    burst_visits   = 0;
    watch_rule     = RULE_IDS;
    collide_cases  = 0;
    foreach (visit_issued[rule]) visit_issued[rule] = 0;

    repeat (4) @(negedge clk);
    release_reset = 1'b1;
    step();

    case (test)
      "init_sweep":       test_init_sweep();
      "expiry_basic":     test_expiry_basic();
      "evt_backpressure": test_evt_backpressure();
      "cmd_race":         test_cmd_race(400);
      "tick_skip":        test_tick_skip();
      "forward_race":     test_forward_race(30);
      "idle_saturate":    test_idle_saturate();
      "reset_mid":        test_reset_mid();
      "slot_collide":     test_slot_collide((RULE_IDS == SMALL_RULE_IDS) ? 4 : 1);
      "pass_load":        test_pass_load(3);
      default:            fail($sformatf("unknown test %s", test));
    endcase

    report_verdict(checks, errors);
  end

endmodule
