// =============================================================================
// tb_key_arb.sv : key arbiter at line rate and under overload
// =============================================================================

`timescale 1ns / 1ps

module tb_key_arb;

  import inv_pkg::*;
  import inv_tb_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned QUEUE_DEPTH = 1;

  // wire time of a frame is (L + 24) x 0.036 cycles, kept as L + 24 bytes
  // against 250 / 9 bytes a cycle
  localparam int unsigned WIRE_EXTRA = 24;
  localparam int unsigned RATE_NUM = 9;
  localparam int unsigned RATE_DEN = 250;

  // ===========================================================================
  // Clock and designs under test
  // ===========================================================================
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // line-rate part: two ingress ports into one arbiter
  logic         [NUM_PORTS-1:0]             rx_valid = '0;
  logic         [NUM_PORTS-1:0][BEAT_W-1:0] rx_data;
  logic         [NUM_PORTS-1:0][KEEP_W-1:0] rx_keep;
  logic         [NUM_PORTS-1:0]             rx_last;
  logic         [NUM_PORTS-1:0]             port_key_valid;
  inv_key_req_t [NUM_PORTS-1:0]             port_key;
  logic                                     line_key_valid;
  inv_key_req_t                             line_key;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic          beat_valid;
    inv_beat_t     beat;
    inv_port_cnt_t cnt;

    inv_ingress #(
        .PORT(SRC_W'(port))
    ) u_ingress (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .enable_i       (1'b1),
        .s_axis_tvalid_i(rx_valid[port]),
        .s_axis_tdata_i (rx_data[port]),
        .s_axis_tkeep_i (rx_keep[port]),
        .s_axis_tlast_i (rx_last[port]),
        .s_axis_tuser_i (1'b0),
        .beat_valid_o   (beat_valid),
        .beat_o         (beat),
        .key_valid_o    (port_key_valid[port]),
        .key_o          (port_key[port]),
        .cnt_o          (cnt)
    );
  end

  inv_key_arb u_line_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .key_valid_i(port_key_valid),
      .key_i      (port_key),
      .shed_i     ('0),
      .key_valid_o(line_key_valid),
      .key_o      (line_key)
  );

  // direct part: the arbiter driven by the testbench
  logic         [NUM_PORTS-1:0] in_valid = '0;
  logic         [NUM_PORTS-1:0] in_shed = '0;
  inv_key_req_t [NUM_PORTS-1:0] in_key;
  logic                         direct_valid;
  inv_key_req_t                 direct_key;

  inv_key_arb u_direct_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .key_valid_i(in_valid),
      .key_i      (in_key),
      .shed_i     (in_shed),
      .key_valid_o(direct_valid),
      .key_o      (direct_key)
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
  // Line-rate stimulus
  // ===========================================================================
  typedef struct packed {
    logic              valid;
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
  } beat_t;

  beat_t port_stim[NUM_PORTS][$];
  int    frames_sent[NUM_PORTS];

  // UDP over IPv4, random addresses and ports
  function automatic void put_frame(input int port, input int at, input int len);
    logic [BEAT_W-1:0] head;
    int beats;
    head         = rand_beat();
    head[96+:16] = 16'h0008;
    head[112+:8] = 8'h45;
    head[184+:8] = 8'd17;
    head[160+:8] = 8'h00;
    head[168+:8] = 8'h00;
    beats        = (len + BEAT_BYTES - 1) / BEAT_BYTES;
    while (port_stim[port].size() < at + beats) begin
      beat_t idle;
      idle      = '0;
      idle.data = rand_beat();
      port_stim[port].push_back(idle);
    end
    for (int b = 0; b < beats; b++) begin
      int bytes;
      bytes = len - b * BEAT_BYTES;
      if (bytes > BEAT_BYTES) begin
        bytes = BEAT_BYTES;
      end
      port_stim[port][at+b].valid = 1'b1;
      port_stim[port][at+b].data  = (b == 0) ? head : rand_beat();
      port_stim[port][at+b].keep  = '0;
      for (int i = 0; i < bytes; i++) begin
        port_stim[port][at+b].keep[i] = 1'b1;
      end
      port_stim[port][at+b].last = (b == beats - 1);
    end
  endfunction

  // frames at the wire rate, first beats rounded up with a running total
  function automatic void line_rate(input int port, input int start, input int frames,
                                    input int mix);
    longint wire_bytes;
    int     at;
    int     len;
    int     lens       [4] = '{60, 61, 64, 65};
    wire_bytes = 0;
    for (int i = 0; i < frames; i++) begin
      at  = start + int'((wire_bytes * RATE_NUM + RATE_DEN - 1) / RATE_DEN);
      len = (mix == 0) ? 64 : (mix == 1) ? 60 : lens[$urandom_range(0, 3)];
      put_frame(port, at, len);
      wire_bytes += len + WIRE_EXTRA;
      frames_sent[port]++;
    end
  endfunction

  // Two tags and 40 bytes of IPv4 options over TCP, so the parser waits for
  // the second beat. Every later beat comes at the latest cycle the paced rx
  // timing allows.
  function automatic void put_paced_frame(input int port, input int at, input int len);
    logic [BEAT_W-1:0] head;
    int                beats;
    int                prev;
    head         = rand_beat();
    head[96+:16] = 16'h0081;
    head[128+:16] = 16'h0081;
    head[160+:16] = 16'h0008;
    head[176+:8] = 8'h4F;
    head[224+:16] = 16'h0000;
    head[248+:8] = 8'd6;
    beats        = (len + BEAT_BYTES - 1) / BEAT_BYTES;
    prev         = at;
    for (int b = 0; b < beats; b++) begin
      int bytes;
      int cycle_at;
      bytes    = (int'(BEAT_BYTES) * (b + 1) < len) ? int'(BEAT_BYTES) * (b + 1) : len;
      cycle_at = at + ((bytes - int'(BEAT_BYTES)) * int'(RATE_NUM) + int'(RATE_DEN) - 1)
                 / int'(RATE_DEN);
      if (b > 0 && cycle_at < prev + 1) begin
        cycle_at = prev + 1;
      end
      while (port_stim[port].size() <= cycle_at) begin
        beat_t idle;
        idle      = '0;
        idle.data = rand_beat();
        port_stim[port].push_back(idle);
      end
      bytes = len - b * int'(BEAT_BYTES);
      if (bytes > int'(BEAT_BYTES)) begin
        bytes = BEAT_BYTES;
      end
      if (port_stim[port][cycle_at].valid) begin
        $display("TEST FAILED");
        $fatal(1, "port %0d: two beats placed in cycle %0d", port, cycle_at);
      end
      port_stim[port][cycle_at].valid = 1'b1;
      port_stim[port][cycle_at].data  = (b == 0) ? head : rand_beat();
      port_stim[port][cycle_at].keep  = '0;
      for (int i = 0; i < bytes; i++) begin
        port_stim[port][cycle_at].keep[i] = 1'b1;
      end
      port_stim[port][cycle_at].last = (b == beats - 1);
      prev = cycle_at;
    end
    first_beats[port].push_back(at);
  endfunction

  // paced frames, first beats at the floor of the running wire time
  function automatic void paced(input int port, input int start, input int frames);
    longint wire_bytes;
    int     at;
    int     len;
    int     pick;
    wire_bytes = 0;
    for (int i = 0; i < frames; i++) begin
      at   = start + int'((wire_bytes * RATE_NUM) / RATE_DEN);
      pick = $urandom_range(0, 9);
      len  = (pick < 3) ? $urandom_range(60, 64)
           : (pick < 5) ? 65 : (pick < 8) ? $urandom_range(92, 140) : $urandom_range(141, 400);
      put_paced_frame(port, at, len);
      wire_bytes += len + WIRE_EXTRA;
      frames_sent[port]++;
    end
  endfunction

  // ===========================================================================
  // Line-rate checks
  // ===========================================================================
  typedef struct packed {
    inv_key_req_t req;
    int           cycle;
  } pending_t;

  pending_t    pending[NUM_PORTS][$];
  int          first_beats[NUM_PORTS][$];
  int          entry_first[NUM_PORTS][$];
  int unsigned max_issue;
  logic [SEQ_W-1:0] next_seq[NUM_PORTS];
  int unsigned keys_in[NUM_PORTS];
  int unsigned keys_out[NUM_PORTS];
  int unsigned max_wait;
  int unsigned discards;

  function automatic void check_line();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_key_valid[port]) begin
        pending_t entry;
        check(port_key[port].seq == next_seq[port], $sformatf(
              "port %0d key seq %0d, expected %0d", port, port_key[port].seq, next_seq[port]));
        next_seq[port] = port_key[port].seq + 1'b1;
        entry.req      = port_key[port];
        entry.cycle    = cycle;
        pending[port].push_back(entry);
        if (first_beats[port].size() != 0) begin
          entry_first[port].push_back(first_beats[port].pop_front());
        end
        keys_in[port]++;
      end
    end
    if (line_key_valid) begin
      int       port;
      int       wait_cycles;
      pending_t entry;
      port = int'(line_key.src);
      if (pending[port].size() == 0) begin
        check(1'b0, $sformatf("key of port %0d that never entered", port));
      end else begin
        entry = pending[port].pop_front();
        check(line_key == entry.req, $sformatf(
              "port %0d key seq %0d out, expected seq %0d", port, line_key.seq, entry.req.seq));
        // one cycle through the output register, the rest is waiting
        wait_cycles = int'(cycle) - entry.cycle - 1;
        if (wait_cycles > int'(max_wait)) begin
          max_wait = wait_cycles;
        end
        check(wait_cycles >= 0 && wait_cycles <= 1, $sformatf(
              "port %0d key seq %0d waited %0d cycles", port, entry.req.seq, wait_cycles));
        check(wait_cycles + 1 <= int'(ARB_MAX_LAT), "arbiter latency within ARB_MAX_LAT");
        // paced frames: the key is issued within the budget of the result deadline
        if (entry_first[port].size() != 0) begin
          int issue;
          issue = int'(cycle) - entry_first[port].pop_front();
          if (issue > int'(max_issue)) begin
            max_issue = issue;
          end
          check(issue <= int'(INGRESS_KEY_LAT + ARB_MAX_LAT), $sformatf(
                "port %0d key seq %0d issued %0d cycles after its first beat, above %0d", port,
                entry.req.seq, issue, INGRESS_KEY_LAT + ARB_MAX_LAT));
        end
        keys_out[port]++;
      end
    end
    if (u_line_arb.discard != '0) begin
      discards++;
    end
  endfunction

  // ===========================================================================
  // Direct stimulus and model
  // ===========================================================================
  // Each port holds one waiting key. A key arriving while one waits, or
  // while its port was shedding in the cycle before, is discarded. Every
  // cycle the port with priority is served if it
  // has a key, else the other, and priority passes to the port after the one
  // served. The served key is on the output in the next cycle.
  inv_key_req_t model_queue    [NUM_PORTS] [$];
  int           model_priority;
  logic         model_valid;
  inv_key_req_t model_key;
  int unsigned  model_discards;
  int unsigned  model_sheds;
  logic [NUM_PORTS-1:0] shed_prev;
  int unsigned  shed_rate;
  int unsigned  direct_rate    [NUM_PORTS];
  int unsigned  direct_keys;
  int unsigned  direct_served  [NUM_PORTS];

  function automatic inv_key_req_t random_key(input int port);
    inv_key_req_t value;
    value.src  = SRC_W'(port);
    value.seq  = SEQ_W'($urandom());
    value.meta = $urandom();
    for (int i = 0; i < KEY_W / 32; i++) begin
      value.key[32*i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic void check_direct();
    check(direct_valid === model_valid, $sformatf(
          "direct valid %0b, expected %0b", direct_valid, model_valid));
    if (model_valid && direct_valid === 1'b1) begin
      check(direct_key === model_key, $sformatf(
            "direct key port %0d meta %h, expected port %0d meta %h",
            direct_key.src,
            direct_key.meta,
            model_key.src,
            model_key.meta
            ));
      direct_keys++;
      direct_served[int'(direct_key.src)]++;
    end
  endfunction

  function automatic void model_direct(input logic [NUM_PORTS-1:0] valid,
                                       input inv_key_req_t [NUM_PORTS-1:0] keys,
                                       input logic [NUM_PORTS-1:0] shed);
    int served;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (valid[port]) begin
        if (shed[port]) begin
          model_sheds++;
        end else if (model_queue[port].size() >= QUEUE_DEPTH) begin
          model_discards++;
        end else begin
          model_queue[port].push_back(keys[port]);
        end
      end
    end
    served = -1;
    for (int step = 0; step < NUM_PORTS; step++) begin
      int port;
      port = (model_priority + step) % NUM_PORTS;
      if (served < 0 && model_queue[port].size() != 0) begin
        served = port;
      end
    end
    model_valid = (served >= 0);
    if (served >= 0) begin
      model_key      = model_queue[served].pop_front();
      model_priority = (served + 1) % NUM_PORTS;
    end
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================
  string test_name;
  int    seed;
  int    offset;
  int    run_cycles;
  bit    direct;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "line_rate_64";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("offset=%d", offset)) begin
      offset = 0;
    end
    void'($urandom(seed));
    // a one-letter suffix names another run of the same test
    if (test_name.len() > 2 && test_name[test_name.len()-2] == "_") begin
      test_name = test_name.substr(0, test_name.len() - 3);
    end

    checks         = 0;
    errors         = 0;
    cycle          = 0;
    max_wait       = 0;
    max_issue      = 0;
    discards       = 0;
    model_priority = 0;
    model_valid    = 1'b0;
    model_discards = 0;
    model_sheds    = 0;
    shed_prev      = '0;
    shed_rate      = 0;
    direct_keys    = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      direct_rate[port]   = 0;
      direct_served[port] = 0;
      frames_sent[port]   = 0;
      next_seq[port]      = '0;
      keys_in[port]       = 0;
      keys_out[port]      = 0;
    end

    direct = (test_name.substr(0, 5) == "direct");
    if (test_name == "line_rate_64") begin
      line_rate(0, 10, 3000, 0);
      line_rate(1, 10 + offset, 3000, 0);
    end else if (test_name == "line_rate_60") begin
      line_rate(0, 10, 3000, 1);
      line_rate(1, 10 + offset, 3000, 1);
    end else if (test_name == "line_rate_mixed") begin
      line_rate(0, 10, 4000, 2);
      line_rate(1, 10 + offset, 4000, 2);
    end else if (test_name == "paced_mixed") begin
      paced(0, 10, 3000);
      paced(1, 10 + offset, 3000);
    end else if (test_name == "direct_overload") begin
      direct_rate[0] = 100;
      direct_rate[1] = 100;
    end else if (test_name == "direct_random") begin
      direct_rate[0] = 30 + $urandom_range(0, 40);
      direct_rate[1] = 30 + $urandom_range(0, 40);
    end else if (test_name == "direct_single") begin
      direct_rate[0] = 100;
      direct_rate[1] = 0;
    end else if (test_name == "direct_shed") begin
      direct_rate[0] = 100;
      direct_rate[1] = 60;
      shed_rate      = 15;
    end else begin
      $display("unknown test %s", test_name);
      $display("TEST FAILED");
      $fatal(1);
    end
    run_cycles = direct ? 20000 : port_stim[0].size() + 40;
    if (!direct && port_stim[1].size() + 40 > run_cycles) begin
      run_cycles = port_stim[1].size() + 40;
    end
    if (!direct) begin
      // the resynchronizing frame ahead of the line-rate stream
      for (int port = 0; port < NUM_PORTS; port++) begin
        put_frame(port, 4, 64);
      end
    end
    $display("test %s seed %0d offset %0d: %0d cycles", test_name, seed, offset, run_cycles);
  end

  always @(negedge clk) begin
    logic         [NUM_PORTS-1:0] valid;
    inv_key_req_t [NUM_PORTS-1:0] keys;

    if (cycle >= 2) begin
      if (direct) begin
        check_direct();
      end else begin
        check_line();
      end
    end

    rst_n <= (cycle >= 2);
    for (int port = 0; port < NUM_PORTS; port++) begin
      beat_t item;
      item = (cycle < port_stim[port].size()) ? port_stim[port][cycle] : '0;
      rx_valid[port] <= item.valid;
      rx_data[port]  <= item.data;
      rx_keep[port]  <= item.keep;
      rx_last[port]  <= item.last;
      valid[port] = (cycle >= 3) && direct && ($urandom_range(1, 100) <= direct_rate[port]);
      keys[port]  = random_key(port);
    end
    in_valid <= valid;
    in_key   <= keys;
    if (cycle >= 2 && direct) begin
      model_direct(valid, keys, shed_prev);
    end
    // shedding comes in stretches of a few cycles
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((cycle >= 3) && direct && ($urandom_range(1, 100) <= shed_rate)) begin
        shed_prev[port] = !shed_prev[port];
      end
    end
    in_shed <= shed_prev;
    cycle++;

    if (cycle >= run_cycles && run_cycles > 0) begin
      finish_test();
    end
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  task automatic finish_test();
    if (direct) begin
      check(direct_keys > 0, "keys issued");
      if (test_name == "direct_overload") begin
        // two keys a cycle against one served: half are discarded
        check(model_discards > 0, "overload discards keys");
        check(direct_served[0] <= direct_served[1] + 1 && direct_served[1] <= direct_served[0] + 1,
              $sformatf("ports served %0d and %0d times", direct_served[0], direct_served[1]));
      end else if (test_name == "direct_shed") begin
        check(model_sheds > 1000, $sformatf("only %0d keys shed", model_sheds));
      end else begin
        check(model_discards == 0 || test_name == "direct_random", $sformatf(
              "%0d keys discarded", model_discards));
      end
      check(model_sheds == 0 || test_name == "direct_shed", $sformatf(
            "%0d keys shed", model_sheds));
      $display("keys issued %0d (port 0 %0d, port 1 %0d), discarded %0d", direct_keys,
               direct_served[0], direct_served[1], model_discards);
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        check(keys_in[port] == frames_sent[port], $sformatf(
              "port %0d: %0d keys for %0d frames", port, keys_in[port], frames_sent[port]));
        check(keys_out[port] == keys_in[port], $sformatf(
              "port %0d: %0d keys out of %0d", port, keys_out[port], keys_in[port]));
        check(pending[port].size() == 0, "no key left behind");
      end
      check(discards == 0, $sformatf("%0d cycles with a discarded key", discards));
      $display("keys %0d + %0d, longest wait %0d cycle(s), discards %0d", keys_out[0], keys_out[1],
               max_wait, discards);
      if (test_name == "paced_mixed") begin
        check(max_issue > 0, "no paced key issue measured");
        $display("longest first beat to key issue %0d cycles", max_issue);
      end
    end
    report_verdict(checks, errors);
  endtask

endmodule
