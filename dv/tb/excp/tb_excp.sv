// =============================================================================
// tb_excp.sv : inv_excp unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_excp;

  import inv_pkg::*;
  import inv_tb_pkg::*;

  localparam int PORTS = int'(NUM_PORTS);
  localparam int RECORDS = 8;
  localparam int WATCHDOG = 200000;

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  localparam bit [31:0] RNG_SEED = 32'h1B87_3593;

  `include "tb_random.svh"

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                  clk = 1'b0;
  logic                                  rst_n;
  int                                    cyc;
  inv_cfg_t                              cfg;
  logic         [ PORTS-1:0]             hdr_valid;
  inv_exc_hdr_t [ PORTS-1:0]             hdr;
  logic         [ PORTS-1:0]             beat_valid;
  logic         [ PORTS-1:0][BEAT_W-1:0] beat_data;
  logic         [ PORTS-1:0][KEEP_W-1:0] beat_keep;
  logic         [ PORTS-1:0]             beat_last;
  logic                                  exc_valid;
  logic         [BEAT_W-1:0]             exc_data;
  logic         [KEEP_W-1:0]             exc_keep;
  logic                                  exc_last;
  logic                                  exc_ready;
  logic         [ PORTS-1:0]             sent;
  logic         [ PORTS-1:0]             refused;

  always #1 clk = ~clk;

  inv_excp u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .hdr_valid_i    (hdr_valid),
      .hdr_i          (hdr),
      .beat_valid_i   (beat_valid),
      .beat_data_i    (beat_data),
      .beat_keep_i    (beat_keep),
      .beat_last_i    (beat_last),
      .m_axis_tvalid_o(exc_valid),
      .m_axis_tdata_o (exc_data),
      .m_axis_tkeep_o (exc_keep),
      .m_axis_tlast_o (exc_last),
      .m_axis_tready_i(exc_ready),
      .sent_o         (sent),
      .refused_o      (refused)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cyc, what);
    end
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct {
    inv_exc_hdr_t      hdr;
    int                beats;
    logic [BEAT_W-1:0] data[2];
    logic [KEEP_W-1:0] keep[2];
  } record_t;

  function automatic inv_key_t random_key();
    inv_key_t key;
    for (int word = 0; word < KEY_W / 32; word++) begin
      key[32*word+:32] = rnd();
    end
    return key;
  endfunction

  function automatic record_t new_record(int port, bit short_only);
    record_t record;
    int      bytes;
    record.hdr.key = random_key();
    record.hdr.meta = inv_exc_meta_t'({rnd(), rnd()});
    record.hdr.meta.port = SRC_W'(port);
    bytes = short_only ? range(60, 64) : range(60, 128);
    record.beats = (bytes > 64) ? 2 : 1;
    for (int index = 0; index < 2; index++) begin
      for (int word = 0; word < BEAT_W / 32; word++) begin
        record.data[index][32*word+:32] = rnd();
      end
      record.keep[index] = '1;
    end
    record.keep[record.beats-1] = KEEP_W'((65'd1 << (bytes - 64 * (record.beats - 1))) - 1);
    return record;
  endfunction

  function automatic record_t sized_record(int port, int beats);
    record_t record;
    record = new_record(port, beats == 1);
    while (record.beats != beats) begin
      record = new_record(port, 0);
    end
    return record;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  // Each port offers a header with its first frame beat and any second beat
  // in the next cycle, as inv_edit does. A port under token pacing offers a
  // new record whenever the bucket model below holds a token for it.
  typedef struct {
    record_t record;
    int      start;
  } offer_t;

  offer_t  offers       [PORTS] [$];
  record_t current      [PORTS];
  bit      busy         [PORTS];
  int      sink_percent;
  int      stall_until;
  bit      paced        [PORTS];
  int      paced_short  [PORTS];
  int      paced_pause  [PORTS];
  int      pause_until  [PORTS];

  // queue a record offer on a port no earlier than the given cycle
  function automatic void offer(int port, int start, bit short_only = 0);
    offer_t item;
    item.record = new_record(port, short_only);
    item.start  = start;
    offers[port].push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Token bucket model
  // ---------------------------------------------------------------------------
  // A bucket of token_burst tokens, at most 8, gains one token every
  // token_period cycles (0 acting as 1) while it holds fewer; a write fills
  // it. A take from a full bucket starts the period, so a record offered
  // token_period cycles after the bucket was emptied finds a token.
  int model_tokens[PORTS];
  int model_timer [PORTS];

  function automatic void model_fill(int port);
    model_tokens[port] = (int'(cfg.token_burst[port]) > 8) ? 8 : int'(cfg.token_burst[port]);
    model_timer[port]  = 0;
  endfunction

  function automatic void model_cycle(int port, bit offered);
    int burst;
    int period;
    burst  = (int'(cfg.token_burst[port]) > 8) ? 8 : int'(cfg.token_burst[port]);
    period = (cfg.token_period[port] == 0) ? 1 : int'(cfg.token_period[port]);
    if (offered && (model_tokens[port] > 0)) begin
      model_tokens[port]--;
    end
    if (model_tokens[port] < burst) begin
      model_timer[port]++;
      if (model_timer[port] >= period) begin
        model_tokens[port]++;
        model_timer[port] = 0;
      end
    end else begin
      model_timer[port] = 0;
    end
  endfunction

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      hdr_valid[port]  <= 1'b0;
      beat_valid[port] <= 1'b0;
      beat_last[port]  <= 1'b0;
      if (rst_n && paced[port] && !busy[port] && (offers[port].size() == 0)
          && (model_tokens[port] > 0) && (cyc >= pause_until[port])) begin
        offer(port, cyc, chance(paced_short[port]));
        if (chance(paced_pause[port])) begin
          pause_until[port] = cyc + range(2, 40);
        end
      end
      if (rst_n && busy[port]) begin
        beat_valid[port] <= 1'b1;
        beat_data[port]  <= current[port].data[1];
        beat_keep[port]  <= current[port].keep[1];
        beat_last[port]  <= 1'b1;
        busy[port] = 0;
      end else if (rst_n && (offers[port].size() != 0) && (offers[port][0].start <= cyc)) begin
        offer_t item;
        item = offers[port].pop_front();
        current[port] = item.record;
        hdr_valid[port]  <= 1'b1;
        hdr[port]        <= item.record.hdr;
        beat_valid[port] <= 1'b1;
        beat_data[port]  <= item.record.data[0];
        beat_keep[port]  <= item.record.keep[0];
        beat_last[port]  <= (item.record.beats == 1);
        busy[port] = (item.record.beats == 2);
      end
    end
    exc_ready <= (cyc >= stall_until) && chance(sink_percent);
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  record_t               expected      [PORTS] [$];
  record_t               last_offer    [PORTS];
  bit                    offered_q     [PORTS];
  int                    n_sent        [PORTS];
  int                    n_refused     [PORTS];
  int                    n_offered     [PORTS];
  int                    n_received    [PORTS];
  // stream state: beat 0 is the key, beat 1 the metadata, then frame beats
  int                    record_beat;
  int                    record_port;
  inv_key_t              record_key;
  record_t               record_want;
  bit                    hold_valid;
  logic     [BEAT_W-1:0] hold_data;
  int                    last_activity;
  // accepted records not yet started on the stream, and beats taken
  int                    backlog       [PORTS];
  int                    backlog_max   [PORTS];
  int                    stream_beats;

  int                    n_met_write   [PORTS];
  // admission outcomes in header order, with the header cycle
  bit                    outcome_sent  [PORTS] [$];
  int                    outcome_cycle [PORTS] [$];
  int                    first_cycle;

  localparam int META_BITS = $bits(inv_exc_meta_t);

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!exc_valid, "exc valid during reset");
      first_cycle = cyc + 1;
      for (int port = 0; port < PORTS; port++) begin
        model_fill(port);
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        n_met_write[port] += int'(hdr_valid[port] && cfg.token_write[port]);
        if (cfg.token_write[port]) begin
          model_fill(port);
        end
        model_cycle(port, hdr_valid[port]);
      end

      // admission outcome of the previous cycle's header
      for (int port = 0; port < PORTS; port++) begin
        if (offered_q[port]) begin
          check(sent[port] ^ refused[port], $sformatf(
                "port %0d: header neither sent nor refused", port));
          if (sent[port]) begin
            expected[port].push_back(last_offer[port]);
            n_sent[port]++;
            backlog[port]++;
            if (backlog[port] > backlog_max[port]) begin
              backlog_max[port] = backlog[port];
            end
          end
          n_refused[port] += int'(refused[port]);
          outcome_sent[port].push_back(sent[port]);
          outcome_cycle[port].push_back(cyc - 1);
        end else begin
          check(!sent[port] && !refused[port], $sformatf("port %0d: count without a header", port));
        end
        offered_q[port] = hdr_valid[port];
        if (hdr_valid[port]) begin
          last_offer[port] = current[port];
          last_offer[port].hdr = hdr[port];
          n_offered[port]++;
          last_activity = cyc;
        end
      end

      // the stream holds a beat until it is taken
      if (hold_valid) begin
        check(exc_valid && (exc_data == hold_data), "exc beat changed before it was taken");
      end
      hold_valid = exc_valid && !exc_ready;
      hold_data  = exc_data;

      if (exc_valid && exc_ready) begin
        last_activity = cyc;
        stream_beats++;
        if (record_beat == 0) begin
          // key beat: the whole key, every byte valid
          check(exc_keep == '1, "key beat keep");
          check(!exc_last, "key beat marked last");
          record_key  = inv_key_t'(exc_data[KEY_W-1:0]);
          record_beat = 1;
        end else if (record_beat == 1) begin
          inv_exc_meta_t got;
          got = inv_exc_meta_t'(exc_data[META_BITS-1:0]);
          check(exc_keep == '1, "metadata beat keep");
          check(exc_data[BEAT_W-1:META_BITS] == '0, "metadata beat upper bits");
          check(!exc_last, "metadata beat marked last");
          record_port = int'(got.port);
          if (expected[record_port].size() == 0) begin
            check(0, $sformatf("record from port %0d that was not accepted", record_port));
            record_want.beats = 2;
          end else begin
            record_want = expected[record_port].pop_front();
            backlog[record_port]--;
            check(got == record_want.hdr.meta, $sformatf(
                  "port %0d: metadata differs or out of order", record_port));
            check(record_key == record_want.hdr.key, $sformatf(
                  "port %0d: key differs or out of order\n  got      %h\n  expected %h",
                  record_port,
                  record_key,
                  record_want.hdr.key
                  ));
          end
          record_beat = 2;
        end else begin
          check(exc_data == record_want.data[record_beat-2], $sformatf(
                "port %0d: record data beat %0d", record_port, record_beat - 2));
          check(exc_keep == record_want.keep[record_beat-2], $sformatf(
                "port %0d: record keep beat %0d", record_port, record_beat - 2));
          check(exc_last == (record_beat - 1 == record_want.beats), $sformatf(
                "port %0d: tlast of beat %0d", record_port, record_beat - 2));
          record_beat++;
          if (exc_last || (record_beat - 2 == record_want.beats)) begin
            record_beat = 0;
            n_received[record_port]++;
          end
        end
      end
      if (cyc > WATCHDOG) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog at cycle %0d", cyc);
      end
    end
    cyc <= cyc + 1;
  end

  task automatic wait_idle(int quiet);
    while ((offers[0].size() != 0) || (offers[1].size() != 0) || busy[0] || busy[1]
           || (expected[0].size() != 0) || (expected[1].size() != 0) || (cyc < stall_until)
           || (cyc < last_activity + quiet)) begin
      @(negedge clk);
    end
  endtask

  task automatic clear_counts();
    stream_beats = 0;
    for (int port = 0; port < PORTS; port++) begin
      n_sent[port]      = 0;
      n_refused[port]   = 0;
      n_offered[port]   = 0;
      n_received[port]  = 0;
      n_met_write[port] = 0;
      backlog_max[port] = backlog[port];
      outcome_sent[port].delete();
      outcome_cycle[port].delete();
    end
  endtask

  // a TOKEN_CFG write: the new value with its one-cycle strobe
  task automatic set_bucket(int port, int period, int burst);
    @(negedge clk);
    cfg.token_period[port] = 16'(period);
    cfg.token_burst[port]  = 4'(burst);
    cfg.token_write[port]  = 1'b1;
    @(negedge clk);
    cfg.token_write[port] = 1'b0;
  endtask

  task automatic set_buckets(int period, int burst);
    for (int port = 0; port < PORTS; port++) begin
      set_bucket(port, period, burst);
    end
  endtask

  // counts start once the TOKEN_CFG writes have settled
  task automatic restart_counts();
    repeat (3) @(posedge clk);
    clear_counts();
  endtask

  // records three cycles apart, then a wait for the unit to go quiet
  task automatic offer_spaced(int port, int records, int quiet, bit short_only = 0);
    for (int index = 0; index < records; index++) begin
      offer(port, cyc + 2 + 3 * index, short_only);
    end
    wait_idle(quiet);
  endtask

  // every accepted record has arrived
  function automatic void check_drained();
    for (int port = 0; port < PORTS; port++) begin
      check(expected[port].size() == 0, $sformatf(
            "port %0d: %0d accepted records never sent", port, expected[port].size()));
      check(n_sent[port] + n_refused[port] == n_offered[port], $sformatf(
            "port %0d: sent plus refused", port));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name;

  // a full bucket takes exactly burst records in a short burst
  task automatic test_tokens();
    for (int round = 0; round < 6; round++) begin
      int burst;
      burst = (round == 5) ? 12 : range(0, 8);
      set_bucket(0, 5000, burst);
      set_bucket(1, 5000, 8);
      restart_counts();
      offer_spaced(0, 10, 50);
      check_drained();
      check(n_sent[0] == ((burst > 8) ? 8 : burst), $sformatf(
            "burst %0d: %0d records sent", burst, n_sent[0]));
      check(n_refused[0] == 10 - ((burst > 8) ? 8 : burst), $sformatf(
            "burst %0d: %0d refused", burst, n_refused[0]));
    end

    // refill: a record one period after the bucket was emptied finds a token
    set_bucket(0, 40, 2);
    restart_counts();
    offer(0, cyc + 2);
    offer(0, cyc + 3);
    offer(0, cyc + 4);
    wait_idle(5);
    check((n_sent[0] == 2) && (n_refused[0] == 1), "bucket of 2 takes two of three");
    clear_counts();
    for (int index = 0; index < 8; index++) begin
      offer(0, cyc + 40 * (index + 1));
    end
    wait_idle(5);
    check(n_sent[0] == 8, $sformatf("one record a period: %0d of 8 sent", n_sent[0]));

    // sustained rate: two offers a period take about one token a period
    clear_counts();
    for (int index = 0; index < 60; index++) begin
      offer(0, cyc + 2 + 20 * index);
    end
    wait_idle(50);
    check((n_sent[0] >= 30) && (n_sent[0] <= 33), $sformatf(
          "rate: %0d of 60 sent at two offers a period", n_sent[0]));

    // long run at an offer every cycle: one token every period
    set_bucket(0, 10, 1);
    restart_counts();
    for (int index = 0; index < 2000; index++) begin
      offer(0, cyc + 2 + index, 1);
    end
    wait_idle(50);
    check((n_sent[0] >= 200) && (n_sent[0] <= 202), $sformatf(
          "rate: %0d of 2000 sent in 2000 cycles at period 10", n_sent[0]));

    // period 0 acts as 1
    set_bucket(0, 0, 1);
    restart_counts();
    offer_spaced(0, 20, 50);
    check(n_sent[0] == 20, $sformatf("period 0: %0d of 20 sent", n_sent[0]));
    check_drained();
  endtask

  // with the sink stalled only 8 records are held
  task automatic test_room();
    set_buckets(2, 8);
    restart_counts();
    stall_until = cyc + 1000;
    for (int index = 0; index < 20; index++) begin
      offer(0, cyc + 10 + 10 * index);
      offer(1, cyc + 15 + 10 * index);
    end
    repeat (400) @(posedge clk);
    for (int port = 0; port < PORTS; port++) begin
      check(n_sent[port] == RECORDS, $sformatf(
            "port %0d: %0d held with the sink stalled", port, n_sent[port]));
      check(n_refused[port] == 20 - RECORDS, $sformatf(
            "port %0d: %0d refused for room", port, n_refused[port]));
    end
    wait_idle(100);
    check_drained();
    for (int port = 0; port < PORTS; port++) begin
      check(n_received[port] == RECORDS, $sformatf(
            "port %0d: %0d records after the stall", port, n_received[port]));
    end
  endtask

  // both ports raise records in the same cycle
  task automatic test_same_cycle();
    set_buckets(16, 8);
    restart_counts();
    for (int index = 0; index < 40; index++) begin
      int start;
      start = cyc + 5 + 40 * index;
      offer(0, start);
      offer(1, start);
    end
    wait_idle(100);
    check_drained();
    check((n_sent[0] == 40) && (n_sent[1] == 40), "same-cycle records not all sent");
    check((n_received[0] == 40) && (n_received[1] == 40), "same-cycle records not all received");
  endtask

  // Two-record bursts on both ports, three cycles apart, with tokens to
  // spare. Four-beat records at token_period 8 fill the stream, so the
  // bursts come every 16 cycles.
  task automatic test_exc_burst();
    set_buckets(8, 8);
    restart_counts();
    for (int index = 0; index < 50; index++) begin
      int start;
      start = cyc + 5 + 16 * index;
      offer(0, start);
      offer(0, start + 3);
      offer(1, start);
      offer(1, start + 3);
    end
    wait_idle(100);
    check_drained();
    check((n_refused[0] == 0) && (n_refused[1] == 0), "burst records refused");
    check((n_received[0] == 100) && (n_received[1] == 100), "burst records lost");
  endtask

  // Both ports raise records in the same cycles, bursts of 8 four-beat or
  // three-beat records two cycles apart, with keys that use all
  // 512 bits. Port 1 carries the complement of port 0's key, so a key beat
  // taken from the wrong record cannot match.
  function automatic inv_key_t pattern_key(int round, int index);
    inv_key_t key;
    unique case (round % 6)
      0:       key = random_key();
      1:       key = '1;
      2:       key = {(KEY_W / 8) {8'hA5}};
      3:       key = inv_key_t'(1) << ((round * 8 + index * 61) % KEY_W);
      4:       key = {random_key() >> (KEY_W / 2), {(KEY_W / 2) {1'b1}}};
      default: key = {1'b1, (KEY_W - 2)'(0), 1'b1} ^ (random_key() & inv_key_t'(index));
    endcase
    return key;
  endfunction

  task automatic test_wide_pairs();
    inv_key_t key;
    for (int round = 0; round < 12; round++) begin
      int start;
      sink_percent = (round % 3 == 2) ? 60 : 100;
      set_buckets(8, 8);
      restart_counts();
      start = cyc + 4;
      for (int index = 0; index < RECORDS; index++) begin
        for (int port = 0; port < PORTS; port++) begin
          offer_t item;
          item.start = start + 2 * index;
          unique case (round % 4)
            // a long record on one port and a short one on the other in turn
            1:       item.record = sized_record(port, (port == index % 2) ? 2 : 1);
            3:       item.record = sized_record(port, 1);
            default: item.record = sized_record(port, 2);
          endcase
          if (port == 0) begin
            key = pattern_key(round, index);
          end
          item.record.hdr.key = (port == 0) ? key : ~key;
          offers[port].push_back(item);
        end
      end
      wait_idle(40);
      check_drained();
      for (int port = 0; port < PORTS; port++) begin
        check((n_sent[port] == RECORDS) && (n_received[port] == RECORDS), $sformatf(
              "round %0d, port %0d: %0d sent and %0d received of %0d",
              round,
              port,
              n_sent[port],
              n_received[port],
              RECORDS
              ));
        check(outcome_cycle[port].size() == RECORDS, "same-cycle offers");
      end
      for (int index = 0; index < outcome_cycle[0].size(); index++) begin
        check(outcome_cycle[0][index] == outcome_cycle[1][index], $sformatf(
              "round %0d: record %0d not raised by both ports in one cycle", round, index));
      end
    end
    sink_percent = 100;
  endtask

  // ---------------------------------------------------------------------------
  // token_period 8: no record with a token is refused for room
  // ---------------------------------------------------------------------------
  // Each paced port offers a record whenever its bucket model holds a token,
  // so a refusal can only be for room. Four-beat records from both ports at
  // one per period each keep the stream busy on every cycle.
  task automatic run_paced(int cycles, int short_percent, int pause_percent, int offset,
                           int period[PORTS] = '{8, 8}, int burst[PORTS] = '{8, 8});
    for (int port = 0; port < PORTS; port++) begin
      set_bucket(port, period[port], burst[port]);
    end
    restart_counts();
    for (int port = 0; port < PORTS; port++) begin
      paced_short[port] = short_percent;
      paced_pause[port] = pause_percent;
      pause_until[port] = cyc + 1 + ((port == 1) ? offset : 0);
      paced[port]       = 1;
    end
    repeat (cycles) @(negedge clk);
    for (int port = 0; port < PORTS; port++) begin
      paced[port] = 0;
    end
    wait_idle(40);
    check_drained();
    for (int port = 0; port < PORTS; port++) begin
      check(n_refused[port] == 0, $sformatf(
            "port %0d, offset %0d: %0d records with a token refused, %0d sent",
            port,
            offset,
            n_refused[port],
            n_sent[port]
            ));
      check(n_received[port] == n_sent[port], $sformatf(
            "port %0d, offset %0d: %0d of %0d records received",
            port,
            offset,
            n_received[port],
            n_sent[port]
            ));
    end
  endtask

  task automatic test_period8();
    int busiest;

    // four-beat records from both ports, every phase between the two buckets
    for (int offset = 0; offset < 24; offset++) begin
      run_paced(400, 0, 0, offset);
      // the ports took every token: the burst and one a period
      for (int port = 0; port < PORTS; port++) begin
        check(n_sent[port] >= RECORDS + (400 - offset) / 8 - 1, $sformatf(
              "offset %0d, port %0d: only %0d records in 400 cycles", offset, port, n_sent[port]));
      end
      busiest = (backlog_max[0] > backlog_max[1]) ? backlog_max[0] : backlog_max[1];
      check(busiest >= RECORDS - 1, $sformatf(
            "offset %0d: at most %0d records waited, the room was never tested", offset, busiest));
    end

    // mixed lengths and pauses that shift the phases
    for (int round = 0; round < 4; round++) begin
      run_paced(5000, 25 * round, 5 + 5 * round, range(0, 15));
      $display("period 8, round %0d: sent %0d and %0d, %0d beats, most waiting %0d and %0d", round,
               n_sent[0], n_sent[1], stream_beats, backlog_max[0], backlog_max[1]);
    end

    // other periods from 8 up and smaller bursts, 12 acting as 8
    for (int round = 0; round < 6; round++) begin
      int period[PORTS];
      int burst [PORTS];
      for (int port = 0; port < PORTS; port++) begin
        period[port] = chance(50) ? 8 : range(9, 14);
        burst[port]  = chance(30) ? 12 : range(1, 8);
      end
      run_paced(3000, 20, 3, range(0, 15), period, burst);
      $display("periods %0d and %0d, bursts %0d and %0d: sent %0d and %0d", period[0], period[1],
               burst[0], burst[1], n_sent[0], n_sent[1]);
    end
  endtask

  // every write refills, also one that repeats the value, and only a write
  task automatic test_refill();
    for (int round = 0; round < 4; round++) begin
      int burst;
      burst = (round == 3) ? 8 : 3 + round;
      set_bucket(0, 3000, burst);
      restart_counts();
      offer_spaced(0, 10, 20);
      check(n_sent[0] == burst, $sformatf(
            "round %0d: %0d sent from a bucket of %0d", round, n_sent[0], burst));

      // no write, no refill
      clear_counts();
      offer_spaced(0, 3, 20);
      check(n_sent[0] == 0, "bucket refilled without a write");

      // the same value again, on the other port as well
      set_bucket(0, 3000, burst);
      set_bucket(1, 16, 8);
      restart_counts();
      offer_spaced(0, 10, 20);
      check(n_sent[0] == burst, $sformatf(
            "round %0d: write of the same value refilled %0d of %0d", round, n_sent[0], burst));
    end

    // a write of the other port leaves this bucket alone
    clear_counts();
    set_bucket(1, 16, 8);
    offer_spaced(0, 3, 20);
    check(n_sent[0] == 0, "port 0 refilled by a port 1 write");
    check_drained();
  endtask

  // a TOKEN_CFG write with headers offered in its cycle
  task automatic write_with_offer(int port, int period, int burst, bit [PORTS-1:0] on_ports);
    int start;
    start = cyc + 4;
    for (int other = 0; other < PORTS; other++) begin
      if (on_ports[other]) begin
        offer(other, start, 1);
      end
    end
    while (cyc != start) begin
      @(negedge clk);
    end
    cfg.token_period[port] = 16'(period);
    cfg.token_burst[port]  = 4'(burst);
    cfg.token_write[port]  = 1'b1;
    @(negedge clk);
    cfg.token_write[port] = 1'b0;
  endtask

  // records offered three cycles apart, fewer than one period of tokens
  task automatic count_burst(int port, int records, int want_sent, string what);
    clear_counts();
    offer_spaced(port, records, 20, 1);
    check(n_sent[port] == want_sent, $sformatf(
          "port %0d, %s: %0d of %0d records sent after the write, expected %0d",
          port,
          what,
          n_sent[port],
          records,
          want_sent
          ));
    check(n_refused[port] == records - want_sent, $sformatf(
          "port %0d, %s: %0d refused", port, what, n_refused[port]));
  endtask

  // A write and a record that meet in one cycle are taken write first, so the
  // record is decided against the refilled bucket and takes one of its
  // tokens. The period is long enough that no token is gained while counting.
  typedef struct {
    int    port;
    int    burst_before;
    int    take_before;
    int    burst_after;
    string what;
  } refill_case_t;

  task automatic test_refill_cycle();
    refill_case_t cases[$];
    cases.push_back('{0, 4, 1, 4, "bucket of 4 holding 3, same value"});
    cases.push_back('{0, 2, 2, 2, "empty bucket of 2, same value"});
    cases.push_back('{1, 8, 8, 3, "empty bucket of 8, rewritten to 3"});
    cases.push_back('{1, 5, 2, 12, "bucket of 5 holding 3, rewritten above 8"});
    cases.push_back('{0, 6, 0, 1, "full bucket of 6, rewritten to 1"});
    cases.push_back('{1, 3, 1, 0, "bucket of 3 holding 2, rewritten to 0"});

    foreach (cases[index]) begin
      int port;
      int bucket;
      port   = cases[index].port;
      bucket = (cases[index].burst_after > 8) ? 8 : cases[index].burst_after;

      // bring the bucket to its starting level
      set_bucket(port, 5000, cases[index].burst_before);
      restart_counts();
      offer_spaced(port, cases[index].take_before, 10, 1);
      check(n_sent[port] == cases[index].take_before, $sformatf(
            "%s: setup sent %0d", cases[index].what, n_sent[port]));

      // the record in the write cycle
      clear_counts();
      write_with_offer(port, 5000, cases[index].burst_after, PORTS'(1) << port);
      wait_idle(10);
      check(n_met_write[port] == 1, $sformatf(
            "%s: %0d headers met the write", cases[index].what, n_met_write[port]));
      check(n_sent[port] == ((bucket > 0) ? 1 : 0), $sformatf(
            "%s: record in the write cycle %s",
            cases[index].what,
            (n_sent[port] != 0) ? "sent" : "refused"
            ));
      check_drained();

      // what is left in the refilled bucket
      count_burst(port, 10, (bucket > 0) ? bucket - 1 : 0, cases[index].what);
    end

    // port 1 offers in the write cycle of port 0 and pays from its own bucket
    set_bucket(0, 5000, 2);
    set_bucket(1, 5000, 4);
    restart_counts();
    write_with_offer(0, 5000, 5, 2'b11);
    wait_idle(10);
    check((n_met_write[0] == 1) && (n_sent[0] == 1) && (n_sent[1] == 1), $sformatf(
          "both ports in the write cycle: %0d met the write, sent %0d and %0d",
          n_met_write[0],
          n_sent[0],
          n_sent[1]
          ));
    count_burst(0, 10, 4, "both ports, port 0 refilled to 5");
    count_burst(1, 10, 3, "both ports, port 1 not refilled");
    check_drained();
  endtask

  // reset in mid traffic: buckets full again and records whole afterwards
  // reset asserted for 4 cycles, with the offers and scoreboard dropped
  task automatic enter_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      offers[port].delete();
      expected[port].delete();
      busy[port]      = 0;
      offered_q[port] = 0;
      backlog[port]   = 0;
    end
    record_beat = 0;
    hold_valid  = 0;
    repeat (4) @(posedge clk);
  endtask

  task automatic test_reset_mid();
    // the traffic empties the buckets, so only the reset refills them after
    sink_percent = 50;
    set_buckets(16, 8);
    for (int port = 0; port < PORTS; port++) begin
      int start;
      start = cyc + 2;
      for (int index = 0; index < 100; index++) begin
        start += range(1, 8);
        offer(port, start);
      end
    end
    repeat (range(150, 300)) @(posedge clk);
    enter_reset();
    @(negedge clk);
    rst_n = 1'b1;
    clear_counts();
    sink_percent = 100;
    for (int index = 0; index < 10; index++) begin
      offer(0, cyc + 1 + index, 1);
      offer(1, cyc + 1 + index, 1);
    end
    wait_idle(100);
    check_drained();
    check((n_sent[0] == 8) && (n_sent[1] == 8), "bucket not full after reset");
    check((n_received[0] == 8) && (n_received[1] == 8), "records lost after reset");
  endtask

  // The buckets hold the reset value of TOKEN_CFGn (period 16, burst 8) and
  // are never written, so only the reset fills them. A record every cycle
  // from the first cycle out of reset takes exactly 8, and the next 8 come
  // before one period has passed. One period after the bucket is emptied a
  // record finds a token again.
  task automatic check_reset_fill(string what);
    for (int port = 0; port < PORTS; port++) begin
      for (int index = 0; index < 16; index++) begin
        offer(port, 0, 1);
      end
    end

    // Release between edges, so the first header meets the first rising edge
    // out of reset.
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      offer(port, first_cycle + 7 + 16, 1);
    end
    wait_idle(20);
    check_drained();

    for (int port = 0; port < PORTS; port++) begin
      check(outcome_sent[port].size() == 17, $sformatf(
            "%s, port %0d: %0d outcomes", what, port, outcome_sent[port].size()));
      for (int index = 0; index < outcome_sent[port].size(); index++) begin
        int cycle_want;
        cycle_want = first_cycle + ((index < 16) ? index : 7 + 16);
        check(outcome_cycle[port][index] == cycle_want, $sformatf(
              "%s, port %0d: record %0d offered at cycle %0d, planned %0d",
              what,
              port,
              index,
              outcome_cycle[port][index],
              cycle_want
              ));
        check(outcome_sent[port][index] == ((index < 8) || (index == 16)), $sformatf(
              "%s, port %0d: record %0d of the first period %s",
              what,
              port,
              index,
              outcome_sent[port][index] ? "sent" : "refused"
              ));
      end
      check(n_received[port] == 9, $sformatf(
            "%s, port %0d: %0d records received", what, port, n_received[port]));
    end
  endtask

  task automatic test_reset_fill();
    check_reset_fill("first reset");

    // empty the buckets, then reset with traffic still offered
    clear_counts();
    for (int index = 0; index < 40; index++) begin
      offer(0, cyc + 2 + index);
      offer(1, cyc + 2 + index);
    end
    repeat (40) @(posedge clk);
    check((n_refused[0] != 0) && (n_refused[1] != 0), "buckets not emptied before the reset");
    enter_reset();
    clear_counts();
    check_reset_fill("reset in mid traffic");
  endtask

  // random offers with a random sink: every accepted record arrives whole
  task automatic test_random();
    sink_percent = 60;
    for (int phase = 0; phase < 6; phase++) begin
      set_bucket(0, range(0, 40), range(0, 10));
      set_bucket(1, range(0, 40), range(0, 10));
      for (int port = 0; port < PORTS; port++) begin
        int start;
        start = cyc + 2;
        for (int index = 0; index < 100; index++) begin
          start += range(1, 30);
          offer(port, start);
        end
      end
      wait_idle(200);
      check_drained();
    end
    $display("random: port 0 sent %0d refused %0d, port 1 sent %0d refused %0d", n_sent[0],
             n_refused[0], n_sent[1], n_refused[1]);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    // +case names the scenario when one scenario runs under several test names
    if (!$value$plusargs("case=%s", test_name) && !$value$plusargs("test=%s", test_name)) begin
      test_name = "tokens";
    end
    seed_from_plusargs();
    checks        = 0;
    errors        = 0;
    cyc           = 0;
    rst_n         = 1'b0;
    cfg           = '0;
    sink_percent  = 100;
    stall_until   = 0;
    last_activity = 0;
    record_beat   = 0;
    hold_valid    = 0;
    for (int port = 0; port < PORTS; port++) begin
      busy[port]        = 0;
      offered_q[port]   = 0;
      paced[port]       = 0;
      paced_short[port] = 0;
      paced_pause[port] = 0;
      pause_until[port] = 0;
      backlog[port]     = 0;
    end

    // TOKEN_CFGn reset value, no write
    for (int port = 0; port < PORTS; port++) begin
      cfg.token_period[port] = 16'h0010;
      cfg.token_burst[port]  = 4'h8;
    end
    clear_counts();
    hdr_valid  = '0;
    beat_valid = '0;
    repeat (5) @(posedge clk);
    if (test_name != "reset_fill") begin
      rst_n = 1'b1;
      repeat (5) @(posedge clk);
    end

    case (test_name)
      "tokens":       test_tokens();
      "room":         test_room();
      "same_cycle":   test_same_cycle();
      "exc_burst":    test_exc_burst();
      "wide_pairs":   test_wide_pairs();
      "period8":      test_period8();
      "refill":       test_refill();
      "refill_cycle": test_refill_cycle();
      "random":       test_random();
      "reset_mid":    test_reset_mid();
      "reset_fill":   test_reset_fill();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    report_verdict(checks, errors);
  end

endmodule
