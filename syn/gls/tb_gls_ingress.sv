// =============================================================================
// tb_gls_ingress.sv : gate-level reset and frame test of inv_ingress
// =============================================================================

`timescale 1ns / 1ps

module tb_gls_ingress;

  // ---------------------------------------------------------------------------
  // Port layout
  // ---------------------------------------------------------------------------
  localparam int BEAT_W = 512;
  localparam int KEEP_W = 64;
  localparam int SEQ_W = 8;
  localparam int BEAT_OUT = BEAT_W + KEEP_W + 2 + SEQ_W + 3;
  localparam int KEY_OUT = 1 + SEQ_W + 32 + 256;
  localparam int CNT_OUT = 1 + 14 + 13;

  localparam int PERIOD = 10;
  localparam int WATCHDOG = 2000;

  // cnt_o fields
  localparam int C_FRAME_IN = CNT_OUT - 1;
  localparam int C_BYTES_LO = CNT_OUT - 15;
  localparam int C_RUNT = 10;

  logic                clk;
  logic                rst_n;
  logic                enable;
  logic                rx_valid;
  logic [  BEAT_W-1:0] rx_data;
  logic [  KEEP_W-1:0] rx_keep;
  logic                rx_last;
  logic                rx_user;
  logic                beat_valid;
  logic [BEAT_OUT-1:0] beat;
  logic                key_valid;
  logic [ KEY_OUT-1:0] key_req;
  logic [ CNT_OUT-1:0] cnt;

  inv_ingress u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .s_axis_tvalid_i(rx_valid),
      .s_axis_tdata_i (rx_data),
      .s_axis_tkeep_i (rx_keep),
      .s_axis_tlast_i (rx_last),
      .s_axis_tuser_i (rx_user),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .key_valid_o    (key_valid),
      .key_o          (key_req),
      .cnt_o          (cnt)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic check_known;
    check(!$isunknown(beat_valid), "beat_valid_o unknown");
    check(!$isunknown(key_valid), "key_valid_o unknown");
    check(!$isunknown(cnt), "cnt_o unknown");
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  logic [7:0] frame     [128];
  int         frame_len;

  // Ethernet, optional VLAN tag, IPv4 without options, UDP or TCP
  task automatic build_frame(input int length, input bit vlan, input logic [7:0] proto);
    int offset;
    for (int i = 0; i < 128; i++) frame[i] = 8'(i * 7 + 3);
    frame_len = length;
    for (int i = 0; i < 6; i++) frame[i] = 8'h10 + 8'(i);
    for (int i = 0; i < 6; i++) frame[6+i] = 8'h20 + 8'(i);
    offset = 12;
    if (vlan) begin
      {frame[12], frame[13]} = 16'h8100;
      {frame[14], frame[15]} = {3'd5, 1'b0, 12'h123};
      offset = 16;
    end
    {frame[offset], frame[offset+1]} = 16'h0800;
    offset += 2;
    frame[offset]    = 8'h45;
    frame[offset+1]  = 8'hb8;
    frame[offset+6]  = 8'h00;
    frame[offset+7]  = 8'h00;
    frame[offset+9]  = proto;
    {frame[offset+12], frame[offset+13], frame[offset+14], frame[offset+15]} = 32'h0a000001;
    {frame[offset+16], frame[offset+17], frame[offset+18], frame[offset+19]} = 32'h0a000002;
    {frame[offset+20], frame[offset+21]} = 16'd4000;
    {frame[offset+22], frame[offset+23]} = 16'd53;
  endtask

  function automatic logic [255:0] expected_key(input bit vlan, input logic [7:0] proto);
    logic [255:0] key;
    key          = '0;
    key[255:240] = 16'd0;
    key[239:192] = 48'h202122232425;
    key[191:144] = 48'h101112131415;
    key[143:128] = 16'h0800;
    key[127:116] = vlan ? 12'h123 : 12'h000;
    key[115:113] = vlan ? 3'd5 : 3'd0;
    key[112:81]  = 32'h0a000001;
    key[80:49]   = 32'h0a000002;
    key[48:41]   = proto;
    key[40:35]   = 6'h2e;
    key[34:19]   = 16'd4000;
    key[18:3]    = 16'd53;
    key[2]       = vlan;
    return key;
  endfunction

  int           keys_seen;
  int           beats_seen;
  int           frames_counted;
  int           runts_counted;
  logic [255:0] last_key;
  logic [ 13:0] last_bytes;

  task automatic send_frame;
    int beats;
    beats = (frame_len + KEEP_W - 1) / KEEP_W;
    for (int b = 0; b < beats; b++) begin
      rx_valid <= 1'b1;
      rx_last  <= (b == beats - 1);
      rx_user  <= 1'b0;
      for (int lane = 0; lane < KEEP_W; lane++) begin
        int index;
        index = b * KEEP_W + lane;
        rx_data[lane*8+:8] <= (index < frame_len) ? frame[index] : 8'h00;
        rx_keep[lane]      <= (index < frame_len);
      end
      @(posedge clk);
    end
    rx_valid <= 1'b0;
    rx_last  <= 1'b0;
    rx_keep  <= '0;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (key_valid === 1'b1) begin
        keys_seen++;
        last_key = key_req[255:0];
      end
      if (beat_valid === 1'b1) begin
        beats_seen++;
      end
      if (cnt[C_FRAME_IN] === 1'b1) begin
        frames_counted++;
        last_bytes = cnt[C_BYTES_LO+:14];
      end
      if (cnt[C_RUNT] === 1'b1) begin
        runts_counted++;
      end
    end
  end

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n    = 1'b0;
    enable   = 1'b0;
    rx_valid = 1'b0;
    rx_data  = '0;
    rx_keep  = '0;
    rx_last  = 1'b0;
    rx_user  = 1'b0;

    // every flop starts unknown, reset must clear the control state
    idle(4);
    #1 check_known();
    rst_n  = 1'b1;
    enable = 1'b1;
    idle(3);
    for (int cycle = 0; cycle < 8; cycle++) begin
      #1 check_known();
      @(posedge clk);
    end

    // the first frame after reset only resynchronizes
    build_frame(64, 1'b0, 8'd17);
    send_frame();
    idle(10);
    check(keys_seen == 0, "key from the resync frame");
    check(frames_counted == 0, "resync frame counted");

    // untagged UDP, one beat
    build_frame(64, 1'b0, 8'd17);
    send_frame();
    idle(10);
    check(keys_seen == 1, "one key for the UDP frame");
    check(last_key == expected_key(1'b0, 8'd17), "UDP key fields");
    check(frames_counted == 1 && last_bytes == 14'd64, "UDP frame count and bytes");
    check(beats_seen == 1, "UDP beat written");

    // tagged TCP, two beats
    build_frame(65, 1'b1, 8'd6);
    send_frame();
    idle(10);
    check(keys_seen == 2, "one key for the TCP frame");
    check(last_key == expected_key(1'b1, 8'd6), "tagged TCP key fields");
    check(frames_counted == 2 && last_bytes == 14'd65, "TCP frame count and bytes");
    check(beats_seen == 3, "TCP beats written");

    // runt, dropped whole
    build_frame(40, 1'b0, 8'd17);
    send_frame();
    idle(10);
    check(keys_seen == 2, "no key for the runt");
    check(runts_counted == 1, "runt counted");
    check(beats_seen == 3, "runt not written");
    #1 check_known();

    if (errors == 0) begin
      $display("TEST PASSED checks=%0d", checks);
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
  end

  initial begin
    #(WATCHDOG * PERIOD);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule
