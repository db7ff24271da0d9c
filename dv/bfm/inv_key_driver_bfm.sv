// =============================================================================
// inv_key_driver_bfm.sv : lookup key port driver and result monitor
// =============================================================================

module inv_key_driver_bfm #(
    parameter int unsigned SEED = 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  longint                                        cycle_i,
    output logic                                          key_valid_o,
    input  logic                                          key_ready_i,
    output inv_pkg::inv_key_t                             key_o,
    output logic                 [   inv_pkg::META_W-1:0] key_meta_o,
    output logic                 [    inv_pkg::LEN_W-1:0] key_len_o,
    input  logic                                          res_valid_i,
    input  logic                                          res_hit_i,
    input  logic                 [inv_pkg::RULE_ID_W-1:0] res_rule_id_i,
    input  logic                 [   inv_pkg::PRIO_W-1:0] res_prio_i,
    input  inv_pkg::inv_action_t                          res_action_i,
    input  logic                 [   inv_pkg::META_W-1:0] res_meta_i
);

  import inv_pkg::*;
  import inv_model_pkg::*;

  typedef enum int {
    OFFER_ALWAYS,     // valid whenever a key is queued
    OFFER_ALTERNATE,  // at most every other cycle
    OFFER_RANDOM,     // with offer_percent probability
    OFFER_PATTERN,    // where bit (cycle mod period) of pattern is set
    OFFER_BURST       // random bursts and gaps of bounded length
  } offer_e;

  offer_e offer_mode;
  int unsigned offer_percent;
  bit [31:0] offer_bits;
  int unsigned offer_period;
  int unsigned burst_max;
  int unsigned gap_max;
  int unsigned burst_left;
  int unsigned gap_left;
  inv_rng rng;

  inv_key_item pending[$];
  inv_key_item accepted[$];
  inv_key_item results[$];
  int unsigned errors;
  longint last_offer;

  initial begin
    rng           = new(stream_seed(SEED));
    offer_mode    = OFFER_ALWAYS;
    offer_percent = 100;
    offer_bits    = '1;
    offer_period  = 32;
    burst_max     = 1;
    gap_max       = 1;
    burst_left    = 0;
    gap_left      = 0;
    errors        = 0;
    last_offer    = -10;
    key_valid_o   = 1'b0;
    key_o         = '0;
    key_meta_o    = '0;
    key_len_o     = '0;
  end

  function automatic void offer_always();
    offer_mode = OFFER_ALWAYS;
  endfunction

  function automatic void offer_alternate();
    offer_mode = OFFER_ALTERNATE;
  endfunction

  function automatic void offer_random(int unsigned percent);
    offer_mode    = OFFER_RANDOM;
    offer_percent = percent;
  endfunction

  function automatic void offer_pattern(bit [31:0] pattern, int unsigned period);
    offer_mode   = OFFER_PATTERN;
    offer_bits   = pattern;
    offer_period = (period == 0 || period > 32) ? 32 : period;
  endfunction

  function automatic void offer_bursts(int unsigned longest_burst, int unsigned longest_gap);
    offer_mode = OFFER_BURST;
    burst_max  = (longest_burst == 0) ? 1 : longest_burst;
    gap_max    = (longest_gap == 0) ? 1 : longest_gap;
    burst_left = 0;
    gap_left   = 0;
  endfunction

  task automatic send(inv_key_item item);
    pending.push_back(item);
  endtask

  function automatic bit idle();
    return pending.size() == 0 && !key_valid_o;
  endfunction

  function automatic void flush();
    pending.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Offer and acceptance
  // ---------------------------------------------------------------------------
  // A key stays on the port until accepted. The accepting cycle is the one
  // before the edge at which both were seen high.
  always @(posedge clk_i) begin
    bit take;
    if (key_valid_o && key_ready_i && rst_ni) begin
      inv_key_item item;
      item = pending.pop_front();
      item.accept_cycle = cycle_i;
      accepted.push_back(item);
    end

    take = 1'b0;
    if (pending.size() != 0 && pending[0].not_before <= cycle_i + 1) begin
      if (key_valid_o && !(key_ready_i && rst_ni)) begin
        take = 1'b1;
      end else begin
        case (offer_mode)
          OFFER_ALTERNATE: take = (cycle_i + 1 - last_offer) >= 2;
          OFFER_RANDOM:    take = rng.chance(offer_percent);
          OFFER_PATTERN:   take = offer_bits[(cycle_i+1)%offer_period];
          OFFER_BURST: begin
            if (burst_left == 0 && gap_left == 0) begin
              burst_left = 1 + rng.below(burst_max);
              gap_left   = 1 + rng.below(gap_max);
            end
            if (burst_left != 0) begin
              take = 1'b1;
              burst_left--;
            end else begin
              gap_left--;
            end
          end
          default:         take = 1'b1;
        endcase
      end
    end
    if (take) begin
      if (!(key_valid_o && !(key_ready_i && rst_ni))) last_offer = cycle_i + 1;
      if (pending[0].offer_cycle < 0) pending[0].offer_cycle = cycle_i + 1;
      key_valid_o <= 1'b1;
      key_o       <= pending[0].key;
      key_meta_o  <= pending[0].meta;
      key_len_o   <= pending[0].length;
    end else begin
      key_valid_o <= 1'b0;
      key_o       <= inv_key_t'(rng.wide());
      key_meta_o  <= rng.next();
      key_len_o   <= LEN_W'(rng.next());
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // The first edge of the run is not sampled. A flop behind a synchronized
  // reset whose synchronizer starts low sees no falling edge in simulation,
  // so it keeps its random start value until that edge clears it.
  bit first_edge = 1'b1;

  always @(posedge clk_i) begin
    if (res_valid_i && !first_edge) begin
      inv_key_item item;
      item              = new();
      item.result_cycle = cycle_i;
      item.hit          = res_hit_i;
      item.rule_id      = res_rule_id_i;
      item.prio         = res_prio_i;
      item.action       = res_action_i;
      item.meta         = res_meta_i;
      results.push_back(item);
      if (!rst_ni) begin
        errors++;
        $display("keys: ERROR cycle %0d: result in reset", cycle_i);
      end
    end
    first_edge = 1'b0;
  end

endmodule
