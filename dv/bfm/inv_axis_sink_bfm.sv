// =============================================================================
// inv_axis_sink_bfm.sv : AXI4-Stream frame sink with random backpressure
// =============================================================================

module inv_axis_sink_bfm #(
    parameter int unsigned SEED   = 1,
    parameter int unsigned DEST_W = 8,
    parameter int unsigned USER_W = 19
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  longint                       cycle_i,
    input  logic                         tvalid_i,
    input  logic   [inv_pkg::BEAT_W-1:0] tdata_i,
    input  logic   [inv_pkg::KEEP_W-1:0] tkeep_i,
    input  logic                         tlast_i,
    input  logic   [         DEST_W-1:0] tdest_i,
    input  logic   [         USER_W-1:0] tuser_i,
    output logic                         tready_o
);

  import inv_pkg::*;
  import inv_model_pkg::*;

  string                     name = "sink";
  int unsigned               ready_percent;
  inv_rng                    rng;

  inv_out_frame              frames        [$];
  inv_out_frame              partial;
  int unsigned               errors;
  int unsigned               frames_cut;
  int unsigned               beats_taken;

  // beat held from the previous cycle while not accepted
  logic                      held_valid;
  logic         [BEAT_W-1:0] held_data;
  logic         [KEEP_W-1:0] held_keep;
  logic                      held_last;
  logic         [DEST_W-1:0] held_dest;
  logic         [USER_W-1:0] held_user;

  initial begin
    rng           = new(stream_seed(SEED));
    ready_percent = 100;
    partial       = null;
    errors        = 0;
    frames_cut    = 0;
    beats_taken   = 0;
    held_valid    = 1'b0;
    tready_o      = 1'b1;
  end

  function automatic void set_ready_percent(int unsigned percent);
    ready_percent = percent;
  endfunction

  function automatic void error(string text);
    errors++;
    $display("%s: ERROR cycle %0d: %s", name, cycle_i, text);
  endfunction

  function automatic bit keep_ok(logic [KEEP_W-1:0] keep, logic last);
    /* verilator no_inline_task */
    if (!last) return keep == '1;
    if (keep == '0) return 1'b0;
    // contiguous from bit 0
    return ((keep + 1) & keep) == '0;
  endfunction

  // nothing is offered while the block is in reset, checked from the second
  // edge of a reset so that flops have seen it
  int unsigned reset_edges = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reset_edges >= 1 && tvalid_i) error("tvalid high in reset");
      reset_edges++;
    end else begin
      reset_edges = 0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // a frame cut by reset is discarded
      if (partial != null) frames_cut++;
      partial    = null;
      held_valid = 1'b0;
    end else begin
      // handshake rules
      if (held_valid && !tvalid_i) error("tvalid dropped before the beat was accepted");
      if (held_valid && tvalid_i && (tdata_i != held_data || tkeep_i != held_keep ||
                                     tlast_i != held_last || tdest_i != held_dest ||
                                     tuser_i != held_user)) begin
        error("beat changed while not accepted");
      end

      if (tvalid_i && tready_o) begin
        beats_taken++;
        if (!keep_ok(tkeep_i, tlast_i)) error($sformatf("bad tkeep %h last %0d", tkeep_i, tlast_i));
        if (partial == null) begin
          partial = new();
          partial.first_cycle = cycle_i;
          partial.tdest = tdest_i;
          partial.tuser = tuser_i;
        end else if (partial.tdest != tdest_i || partial.tuser != tuser_i) begin
          error("tdest or tuser changed inside a frame");
        end
        for (int lane = 0; lane < KEEP_W; lane++) begin
          if (tkeep_i[lane]) partial.data.push_back(tdata_i[8*lane+:8]);
        end
        partial.beats++;
        if (tlast_i) begin
          partial.last_cycle = cycle_i;
          frames.push_back(partial);
          partial = null;
        end
      end else if (tvalid_i && partial == null && !held_valid) begin
        // first offer of a frame, stalled
        partial = new();
        partial.first_cycle = cycle_i;
        partial.tdest = tdest_i;
        partial.tuser = tuser_i;
      end

      held_valid = tvalid_i && !tready_o;
      held_data  = tdata_i;
      held_keep  = tkeep_i;
      held_last  = tlast_i;
      held_dest  = tdest_i;
      held_user  = tuser_i;

      tready_o <= (ready_percent >= 100) ? 1'b1 : rng.chance(ready_percent);
    end
  end

endmodule
