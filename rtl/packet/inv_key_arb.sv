// =============================================================================
// inv_key_arb.sv : per-port key queues and round-robin key issue
// =============================================================================

`include "inv_assert.svh"

module inv_key_arb (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                  [inv_pkg::NUM_PORTS-1:0] key_valid_i,
    input  inv_pkg::inv_key_req_t [inv_pkg::NUM_PORTS-1:0] key_i,
    input  logic                  [inv_pkg::NUM_PORTS-1:0] shed_i,
    output logic                                           key_valid_o,
    output inv_pkg::inv_key_req_t                          key_o
);

  import inv_pkg::*;

  // One waiting key per port covers two ports within line rate. A deeper
  // queue only holds keys past the result deadline under overload, so their
  // frames would be late anyway and the keys behind them too.
  localparam int unsigned QUEUE_DEPTH = 1;
  localparam int unsigned KEY_REQ_W = $bits(inv_key_req_t);
  localparam int unsigned PORT_W = clog2_min1(NUM_PORTS);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 3) + 1;

  // ===========================================================================
  // Per-port queues
  // ===========================================================================
  // A key that finds its queue empty and wins the grant goes straight to the
  // output register, to keep the arbiter at one cycle. Any other key waits.
  logic         [NUM_PORTS-1:0] queue_valid;
  logic         [NUM_PORTS-1:0] queue_full;
  inv_key_req_t [NUM_PORTS-1:0] queue_head;
  logic         [NUM_PORTS-1:0] queue_push;
  logic         [NUM_PORTS-1:0] queue_pop;
  logic         [NUM_PORTS-1:0] request;
  inv_key_req_t [NUM_PORTS-1:0] candidate;
  logic         [NUM_PORTS-1:0] grant;
  logic         [NUM_PORTS-1:0] discard;
  logic         [NUM_PORTS-1:0] shed_q;
  logic         [NUM_PORTS-1:0] offered;

  // A port whose editor owes too many ops has its new keys discarded, so
  // its frames go late without adding results. The flop only eases timing
  // between the two units.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shed_q <= '0;
    end else begin
      shed_q <= shed_i;
    end
  end

  assign offered = key_valid_i & ~shed_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    logic [KEY_REQ_W-1:0] head_bits;
    logic [  COUNT_W-1:0] count;

    inv_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH(KEY_REQ_W)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (queue_push[port]),
        .wdata_i(key_i[port]),
        .full_o (queue_full[port]),
        .pop_i  (queue_pop[port]),
        .valid_o(queue_valid[port]),
        .rdata_o(head_bits),
        .count_o(count)
    );

    assign queue_head[port] = inv_key_req_t'(head_bits);
    assign request[port] = queue_valid[port] || offered[port];
    assign candidate[port] = queue_valid[port] ? queue_head[port] : key_i[port];
    assign queue_pop[port] = grant[port] && queue_valid[port];
    assign discard[port] = key_valid_i[port] && (queue_full[port] || shed_q[port]);
    assign queue_push[port] = offered[port] && !queue_full[port]
                           && !(grant[port] && !queue_valid[port]);

    `INV_ASSERT(count_bound, 32'(count) <= QUEUE_DEPTH)
    `INV_COVER(key_discarded, discard[port])
    `INV_COVER(key_bypassed, grant[port] && !queue_valid[port])
    `INV_COVER(key_shed, key_valid_i[port] && shed_q[port])
  end

  // ===========================================================================
  // Round robin
  // ===========================================================================
  logic [PORT_W-1:0] priority_q;
  logic [PORT_W-1:0] winner;

  always_comb begin
    grant  = '0;
    winner = '0;
    for (int unsigned step = 0; step < NUM_PORTS; step++) begin
      int unsigned port;
      port = 32'(priority_q) + NUM_PORTS - 1 - step;
      if (port >= NUM_PORTS) begin
        port = port - NUM_PORTS;
      end
      if (request[port]) begin
        winner = PORT_W'(port);
      end
    end
    grant[winner] = |request;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (|request) begin
      priority_q <= (32'(winner) == NUM_PORTS - 1) ? '0 : winner + 1'b1;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  logic         key_valid_q;
  inv_key_req_t key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= |request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|request) begin
      key_q <= candidate[winner];
    end
  end

  assign key_valid_o = key_valid_q;
  assign key_o       = key_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(two_or_more_ports, NUM_PORTS >= 2)
  `INV_ASSERT(grant_onehot, $onehot0(grant))
  `INV_ASSERT(grant_requested, (grant & ~request) == '0)
  `INV_ASSERT(grant_when_requested, (|request) |-> (|grant))
  `INV_ASSERT_KNOWN(key_valid_known, key_valid_o)

endmodule
