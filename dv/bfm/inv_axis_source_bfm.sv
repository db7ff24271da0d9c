// =============================================================================
// inv_axis_source_bfm.sv : AXI4-Stream frame source with line-rate pacing
// =============================================================================

module inv_axis_source_bfm #(
    parameter int unsigned SEED = 1
) (
    input  logic                         clk_i,
    input  longint                       cycle_i,
    output logic                         tvalid_o,
    output logic   [inv_pkg::BEAT_W-1:0] tdata_o,
    output logic   [inv_pkg::KEEP_W-1:0] tkeep_o,
    output logic                         tlast_o,
    output logic                         tuser_o
);

  import inv_pkg::*;
  import inv_model_pkg::*;

  // wire time in ticks: one cycle of 2.222 ns is 2,000 ticks and one bit at
  // 100 Gb/s is 9 ticks, so a frame of L bytes costs (L + 24) x 72 ticks
  localparam longint TICKS_PER_CYCLE = 2000;
  localparam longint TICKS_PER_BYTE = 72;

  // Paced mode spreads the beats of a frame as a MAC would hand them over.
  // Beat k comes by the first beat's cycle plus the wire time of the bytes
  // after the first beat, rounded up, or in the cycle after beat k - 1 when
  // that is later, and up to jitter cycles earlier.
  bit paced;
  int unsigned jitter;
  longint due[$];

  inv_frame pending[$];
  inv_frame current;
  int unsigned beat_index;
  int unsigned gap_left;
  longint next_start;
  bit busy;
  inv_rng rng;

  // frames started, beats driven and idle cycles inside frames
  int unsigned frames_started;
  int unsigned beats_driven;
  int unsigned idle_inside;

  initial begin
    rng            = new(stream_seed(SEED));
    paced          = 1'b0;
    jitter         = 0;
    current        = null;
    busy           = 1'b0;
    next_start     = 0;
    frames_started = 0;
    beats_driven   = 0;
    idle_inside    = 0;
    tvalid_o       = 1'b0;
    tdata_o        = '0;
    tkeep_o        = '0;
    tlast_o        = 1'b0;
    tuser_o        = 1'b0;
  end

  task automatic send(inv_frame frame);
    pending.push_back(frame);
  endtask

  function automatic bit idle();
    return pending.size() == 0 && current == null;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk_i);
  endtask

  // drop queued frames that have not started
  function automatic void flush();
    pending.delete();
  endfunction

  // restart the line-rate accumulator from the present cycle
  function automatic void resync(longint now);
    next_start = now * TICKS_PER_CYCLE;
  endfunction

  // first cycle in which a frame without burst may start
  function automatic longint free_from();
    return (next_start + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE;
  endfunction

  function automatic void set_paced(bit enable, int unsigned spread);
    paced  = enable;
    jitter = spread;
  endfunction

  // cycle of each later beat, counted from the first
  function automatic void plan_beats(int unsigned length);
    longint previous;
    int unsigned beats;
    due.delete();
    previous = 0;
    beats = (length + KEEP_W - 1) / KEEP_W;
    for (int unsigned beat = 1; beat < beats; beat++) begin
      longint through;
      longint latest;
      longint chosen;
      through = longint'((length < (beat + 1) * KEEP_W) ? length : (beat + 1) * KEEP_W);
      latest  = ((through - KEEP_W) * TICKS_PER_BYTE + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE;
      if (latest < previous + 1) latest = previous + 1;
      chosen = latest - longint'(rng.below(jitter + 1));
      if (chosen < previous + 1) chosen = previous + 1;
      due.push_back(chosen);
      previous = chosen;
    end
  endfunction

  function automatic logic [BEAT_W-1:0] garbage();
    logic [BEAT_W-1:0] value;
    for (int word = 0; word < BEAT_W / 32; word++) value[word*32+:32] = rng.next();
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat generation
  // ---------------------------------------------------------------------------
  // Outputs set at a clock edge are valid in the following cycle, which is the
  // cycle number recorded for the frame.
  always @(posedge clk_i) begin
    longint now;
    now = cycle_i + 1;

    if (current == null && pending.size() != 0) begin
      inv_frame head;
      head = pending[0];
      if (head.gap != 0) begin
        head.gap--;
      end else if (head.not_before > now) begin
        // held for a fixed cycle
      end else if (head.burst || now * TICKS_PER_CYCLE >= next_start) begin
        current = pending.pop_front();
        beat_index = 0;
        due.delete();
        if (current.beat_at.size() != 0) due = current.beat_at;
        else if (paced) plan_beats(current.data.size());
        if (current.burst || next_start < (now - 1) * TICKS_PER_CYCLE) begin
          next_start = now * TICKS_PER_CYCLE;
        end
        next_start += (longint'(current.data.size()) + WIRE_EXTRA) * TICKS_PER_BYTE;
      end
    end

    if (current != null && beat_index != 0 && due.size() != 0 &&
        now < current.first_cycle + due[beat_index-1]) begin
      idle_inside++;
      tvalid_o <= 1'b0;
      tdata_o  <= garbage();
      tkeep_o  <= rng.next() & 64'hFFFF;
      tlast_o  <= rng.next() & 1;
      tuser_o  <= rng.next() & 1;
    end else if (current != null) begin
      logic [BEAT_W-1:0] data;
      logic [KEEP_W-1:0] keep;
      int base;
      base = beat_index * KEEP_W;
      data = garbage();
      keep = '0;
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (base + lane < current.data.size()) begin
          data[8*lane+:8] = current.data[base+lane];
          keep[lane] = 1'b1;
        end
      end
      tvalid_o <= 1'b1;
      tdata_o  <= data;
      tkeep_o  <= keep;
      if (beat_index == 0) begin
        current.first_cycle = now;
        frames_started++;
      end
      beats_driven++;
      if (base + KEEP_W >= current.data.size()) begin
        tlast_o <= 1'b1;
        tuser_o <= current.mac_error;
        current.last_cycle = now;
        current.sent = 1'b1;
        current = null;
      end else begin
        tlast_o <= 1'b0;
        // MAC error is sampled with tlast only
        tuser_o <= rng.next() & 1;
        beat_index++;
      end
    end else begin
      tvalid_o <= 1'b0;
      tdata_o  <= garbage();
      tkeep_o  <= rng.next() & 64'hFFFF;
      tlast_o  <= rng.next() & 1;
      tuser_o  <= rng.next() & 1;
    end
  end

endmodule
