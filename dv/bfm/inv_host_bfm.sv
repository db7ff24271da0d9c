// =============================================================================
// inv_host_bfm.sv : host driver, registers, commands and completions
// =============================================================================

module inv_host_bfm (
    input  logic                             clk_i,
    input  longint                           cycle_i,
    output logic                             awvalid_o,
    input  logic                             awready_i,
    output logic   [inv_reg_pkg::ADDR_W-1:0] awaddr_o,
    output logic   [                    2:0] awprot_o,
    output logic                             wvalid_o,
    input  logic                             wready_i,
    output logic   [                   31:0] wdata_o,
    output logic   [                    3:0] wstrb_o,
    input  logic                             bvalid_i,
    output logic                             bready_o,
    input  logic   [                    1:0] bresp_i,
    output logic                             arvalid_o,
    input  logic                             arready_i,
    output logic   [inv_reg_pkg::ADDR_W-1:0] araddr_o,
    output logic   [                    2:0] arprot_o,
    input  logic                             rvalid_i,
    output logic                             rready_o,
    input  logic   [                   31:0] rdata_i,
    input  logic   [                    1:0] rresp_i
);

  import inv_pkg::*;
  import inv_reg_pkg::*;
  import inv_model_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int unsigned NUM_COUNTERS = 15;

  // CPL_HEAD fields
  localparam int unsigned CPL_VALID_BIT = 0;
  localparam int unsigned CPL_OPCODE_LSB = 4;
  localparam int unsigned CPL_STATUS_LSB = 8;
  localparam int unsigned CPL_TAG_LSB = 16;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned STATUS_W = 4;
  localparam logic [31:0] CPL_HEAD_FIELDS = 32'hFFFF_0FF1;

  inv_model                model;
  inv_cmd_rec              command_queue   [$];
  inv_cmd_rec              outstanding     [$];
  inv_cmd_rec              history         [$];
  bit                      poll_enable;
  int unsigned             poll_gap;
  // commands rung and not yet completed before the stager waits; the
  // command FIFO refuses the ninth waiting command
  int unsigned             max_outstanding;
  int unsigned             errors;
  int unsigned             checks;
  logic        [TAG_W-1:0] next_tag;
  // empty-queue data check after each pop, and how often it ran
  bit                      empty_check_due;
  bit                      popped_data;
  int unsigned             empty_checks;
  int unsigned             stale_checks;

  // staging registers as last written, so only changed words are sent
  logic        [     31:0] staged          [logic [ADDR_W-1:0]];

  inv_axil_master_bfm #(
      .ADDR_W(ADDR_W)
  ) u_master (
      .clk_i    (clk_i),
      .cycle_i  (cycle_i),
      .awvalid_o(awvalid_o),
      .awready_i(awready_i),
      .awaddr_o (awaddr_o),
      .awprot_o (awprot_o),
      .wvalid_o (wvalid_o),
      .wready_i (wready_i),
      .wdata_o  (wdata_o),
      .wstrb_o  (wstrb_o),
      .bvalid_i (bvalid_i),
      .bready_o (bready_o),
      .bresp_i  (bresp_i),
      .arvalid_o(arvalid_o),
      .arready_i(arready_i),
      .araddr_o (araddr_o),
      .arprot_o (arprot_o),
      .rvalid_i (rvalid_i),
      .rready_o (rready_o),
      .rdata_i  (rdata_i),
      .rresp_i  (rresp_i)
  );

  initial begin
    model           = null;
    poll_enable     = 1'b0;
    poll_gap        = 4;
    max_outstanding = 6;
    errors          = 0;
    checks          = 0;
    next_tag        = 16'h0100;
    empty_check_due = 1'b0;
    popped_data     = 1'b0;
    empty_checks    = 0;
    stale_checks    = 0;
  end

  function automatic void error(string text);
    errors++;
    $display("host: ERROR cycle %0d: %s", cycle_i, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    u_master.write_resp(addr, data, resp);
    checks++;
    if (resp != RESP_OKAY) error($sformatf("write %h to %h: response %0d", data, addr, resp));
  endtask

  task automatic reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    longint done;
    u_master.read_timed(addr, data, resp, done);
    checks++;
    if (resp != RESP_OKAY) error($sformatf("read of %h: response %0d", addr, resp));
  endtask

  task automatic reg_read_timed(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                                output longint done);
    logic [1:0] resp;
    u_master.read_timed(addr, data, resp, done);
    checks++;
    if (resp != RESP_OKAY) error($sformatf("read of %h: response %0d", addr, resp));
  endtask

  // forget what the staging registers hold, after a reset
  function automatic void forget();
    staged.delete();
    outstanding.delete();
    command_queue.delete();
    empty_check_due = 1'b0;
  endfunction

  task automatic stage(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    if (staged.exists(addr) && staged[addr] == data) return;
    reg_write(addr, data);
    staged[addr] = data;
  endtask

  task automatic stage_command(input inv_cmd_t cmd);
    logic [ACTION_W-1:0] action;
    action = cmd.action;
    stage(REG_CMD_CTRL, {cmd.tag, 8'h00, cmd.clear, cmd.bank, cmd.opcode});
    stage(REG_CMD_RULE, 32'(cmd.rule_id));
    stage(REG_CMD_PRIO, {cmd.timeout, cmd.prio});
    stage(REG_CMD_SLOT, {cmd.retire_en, 4'h0, cmd.retire_slot, 5'h0, cmd.slot});
    stage(REG_CMD_PROF, {
          2'b00, cmd.profile.dst_prefix, 2'b00, cmd.profile.src_prefix, 3'b000, cmd.profile.field_en
          });
    stage(REG_CMD_SEED, cmd.profile.seed);
    for (int word = 0; word < KEY_WORDS; word++) begin
      stage(REG_CMD_KEY0 + ADDR_W'(4 * word), cmd.key[32*word+:32]);
      stage(REG_CMD_MASK0 + ADDR_W'(4 * word), cmd.mask[32*word+:32]);
    end
    for (int word = 0; word < ACT_WORDS; word++) begin
      logic [31:0] value;
      value = '0;
      for (int bit_idx = 0; bit_idx < 32; bit_idx++) begin
        if (32 * word + bit_idx < ACTION_W) value[bit_idx] = action[32*word+bit_idx];
      end
      stage(REG_CMD_ACT0 + ADDR_W'(4 * word), value);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  // One process stages and rings every command. The model takes a command
  // once its doorbell is answered OKAY, so a refused doorbell leaves it
  // untouched.
  initial begin
    forever begin
      inv_cmd_rec rec;
      logic [1:0] resp;
      longint accepted;
      longint done;
      @(posedge clk_i);
      while (command_queue.size() != 0) begin
        rec = command_queue[0];
        // keep the command FIFO from filling, unless a refusal is wanted
        while (rec.expect_ok && outstanding.size() >= max_outstanding) @(posedge clk_i);
        stage_command(rec.cmd);
        if (rec.ring_at >= 0) begin
          inv_bus_req req;
          u_master.write_from(REG_DOORBELL, 32'h1, rec.ring_at, req);
          rec.doorbell_cycle = req.offered;
          resp               = req.resp;
          accepted           = req.accepted;
          done               = req.done;
        end else begin
          rec.doorbell_cycle = cycle_i;
          u_master.write_timed(REG_DOORBELL, 32'h1, resp, accepted, done);
        end
        rec.accept_cycle   = accepted;
        rec.response_cycle = done;
        if (resp == RESP_OKAY) begin
          rec.expected = model.apply(rec.cmd);
          rec.version  = model.version;
          outstanding.push_back(rec);
          history.push_back(rec);
        end
        void'(command_queue.pop_front());
        rec.doorbell_resp = resp;
        rec.rung = 1'b1;
        if (resp != RESP_OKAY) begin
          rec.finished = 1'b1;
          if (rec.expect_ok) begin
            error($sformatf("doorbell of %s refused, response %0d", rec.cmd.opcode.name(), resp));
          end
        end
      end
    end
  end

  function automatic inv_cmd_rec queue_command(input inv_cmd_t command, input bit expect_ok);
    inv_cmd_t   cmd;
    inv_cmd_rec rec;
    cmd = command;
    cmd.tag = next_tag;
    next_tag++;
    rec = new(cmd);
    rec.expect_ok = expect_ok;
    command_queue.push_back(rec);
    return rec;
  endfunction

  // a doorbell that may be refused
  task automatic issue(input inv_cmd_t command, output inv_cmd_rec rec, output logic [1:0] resp);
    rec = queue_command(command, 1'b0);
    wait (rec.rung);
    resp = rec.doorbell_resp;
  endtask

  task automatic send(input inv_cmd_t command, output inv_cmd_rec rec);
    rec = queue_command(command, 1'b1);
    wait (rec.rung);
  endtask

  // a command whose doorbell write is offered in a given cycle, or as soon
  // after it as staging allows
  task automatic run_at(input inv_cmd_t command, input longint ring_at, output inv_cmd_rec rec);
    rec = queue_command(command, 1'b1);
    rec.ring_at = ring_at;
    wait (rec.finished);
  endtask

  task automatic wait_done(input inv_cmd_rec rec, input longint limit);
    if (limit < rec.limit) rec.limit = limit;
    wait (rec.finished);
  endtask

  task automatic run(input inv_cmd_t command, output inv_cmd_rec rec);
    rec = queue_command(command, 1'b1);
    wait (rec.finished);
  endtask

  // run and require one status
  task automatic run_expect(input inv_cmd_t command, input inv_status_e status,
                            output inv_cmd_rec rec);
    run(command, rec);
    checks++;
    if (rec.status != status) begin
      error($sformatf(
            "%s tag %h: status %s, %s wanted",
            command.opcode.name(),
            rec.cmd.tag,
            rec.status.name(),
            status.name()
            ));
    end
  endtask

  task automatic wait_all(input longint limit);
    longint start;
    start = cycle_i;
    while (outstanding.size() != 0 || command_queue.size() != 0) begin
      @(posedge clk_i);
      if (cycle_i - start > limit) begin
        error($sformatf("%0d commands not complete after %0d cycles", outstanding.size(), limit));
        return;
      end
    end
  endtask

  // the oldest command waits at most its limit
  always @(posedge clk_i) begin
    if (outstanding.size() != 0) begin
      inv_cmd_rec rec;
      rec = outstanding[0];
      if (!rec.timed_out && cycle_i - rec.doorbell_cycle > rec.limit) begin
        rec.timed_out = 1'b1;
        rec.finished  = 1'b1;
        error(
            $sformatf(
            "%s tag %h not complete after %0d cycles", rec.cmd.opcode.name(), rec.cmd.tag, rec.limit
            ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion poller
  // ---------------------------------------------------------------------------
  // opcodes 9 to 15 have no name
  function automatic string opcode_text(inv_opcode_e opcode);
    if (opcode.name() == "") return $sformatf("opcode %0d", opcode);
    return opcode.name();
  endfunction

  // every field of a completion against its command, data words included
  function automatic void check_completion(inv_cmd_rec rec, logic [31:0] head);
    inv_status_e status;
    string name;
    name   = opcode_text(rec.cmd.opcode);
    status = inv_status_e'(head[CPL_STATUS_LSB+:STATUS_W]);
    check((head & ~CPL_HEAD_FIELDS) == 0, $sformatf(
          "%s tag %h: CPL_HEAD %h has reserved bits set", name, rec.cmd.tag, head));
    check(
        head[CPL_TAG_LSB+:TAG_W] == rec.cmd.tag && head[CPL_OPCODE_LSB+:OPCODE_W] == rec.cmd.opcode,
        $sformatf("completion %h for %s tag %h", head, name, rec.cmd.tag));
    check(rec.expected.allowed[status], $sformatf(
          "%s tag %h: status %0d (%s) not allowed (%s expected)",
          name,
          rec.cmd.tag,
          head[CPL_STATUS_LSB+:STATUS_W],
          status.name(),
          rec.expected.likely.name()
          ));
    if (!(rec.cmd.opcode == CMD_STATS_READ && status == ST_OK)) begin
      check(rec.data0 == 0 && rec.data1 == 0, $sformatf(
            "%s tag %h status %s: data0 %h data1 %h, zero expected",
            name,
            rec.cmd.tag,
            status.name(),
            rec.data0,
            rec.data1
            ));
    end
  endfunction

  task automatic take_completion(input logic [31:0] head, input longint done);
    inv_cmd_rec rec;
    logic [31:0] low;
    logic [31:0] high;
    if (outstanding.size() == 0) begin
      error($sformatf("completion %h without a command", head));
      reg_write(REG_CPL_POP, 32'h1);
      return;
    end
    rec            = outstanding[0];
    rec.status     = inv_status_e'(head[CPL_STATUS_LSB+:STATUS_W]);
    rec.done_cycle = done;

    // data words
    reg_read(REG_CPL_DATA0_L, low);
    reg_read(REG_CPL_DATA0_H, high);
    rec.data0 = {high, low};
    reg_read(REG_CPL_DATA1_L, low);
    reg_read(REG_CPL_DATA1_H, high);
    rec.data1 = {high, low};
    check_completion(rec, head);

    // model
    if (rec.cmd.opcode == CMD_STATS_READ && rec.status == ST_OK) begin
      model.complete_read(rec.version, rec.response_cycle, done, rec.data0, rec.data1);
    end
    if (rec.cmd.opcode == CMD_EXACT_INSERT) begin
      if (rec.status == ST_FULL) model.refuse_insert(rec.version);
      else model.settle_insert(rec.version);
    end
    reg_write(REG_CPL_POP, 32'h1);
    void'(outstanding.pop_front());
    empty_check_due = 1'b1;
    popped_data = rec.data0 != 0 || rec.data1 != 0;
    rec.done = 1'b1;
    rec.finished = 1'b1;
  endtask

  // The data registers read zero while the queue is empty. A completion
  // posted during these reads would show its data, so CPL_HEAD is read again
  // and the check applies only when it is still empty. Only this poller pops,
  // so the queue was then empty throughout.
  task automatic check_empty_data();
    logic [31:0] data [4];
    logic [31:0] head;
    reg_read(REG_CPL_DATA0_L, data[0]);
    reg_read(REG_CPL_DATA0_H, data[1]);
    reg_read(REG_CPL_DATA1_L, data[2]);
    reg_read(REG_CPL_DATA1_H, data[3]);
    reg_read(REG_CPL_HEAD, head);
    if (head[CPL_VALID_BIT] || !poll_enable) return;
    check(head == 0, $sformatf("CPL_HEAD %h with the queue empty", head));
    check(data[0] == 0 && data[1] == 0 && data[2] == 0 && data[3] == 0, $sformatf(
          "CPL_DATA0_L/H %h %h CPL_DATA1_L/H %h %h with the queue empty",
          data[0],
          data[1],
          data[2],
          data[3]
          ));
    empty_check_due = 1'b0;
    empty_checks++;
    if (popped_data) stale_checks++;
  endtask

  initial begin
    forever begin
      @(posedge clk_i);
      if (poll_enable && (outstanding.size() != 0 || empty_check_due)) begin
        logic [31:0] head;
        longint done;
        reg_read_timed(REG_CPL_HEAD, head, done);
        // a completion seen before its doorbell process has logged the
        // command is left for the next poll
        if (head[CPL_VALID_BIT] && outstanding.size() == 0) begin
          empty_check_due = 1'b0;
        end else if (head[CPL_VALID_BIT] && poll_enable) begin
          take_completion(head, done);
        end else begin
          if (!head[CPL_VALID_BIT]) begin
            check(head == 0, $sformatf("CPL_HEAD %h with the queue empty", head));
            if (empty_check_due && poll_enable) check_empty_data();
          end
          repeat (poll_gap) @(posedge clk_i);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------
  // Head, rule and information word of an empty event queue read zero. An
  // event queued during the reads leaves checked low. The caller must be the
  // only process that pops events.
  task automatic check_empty_events(output bit checked);
    logic [31:0] head;
    logic [31:0] rule;
    logic [31:0] info;
    logic [31:0] head_after;
    reg_read(REG_EVT_HEAD, head);
    reg_read(REG_EVT_RULE, rule);
    reg_read(REG_EVT_INFO, info);
    reg_read(REG_EVT_HEAD, head_after);
    checked = !head[0] && !head_after[0];
    if (!checked) return;
    check(
        head == 0 && head_after == 0 && rule == 0 && info == 0, $sformatf(
        "EVT_HEAD %h %h EVT_RULE %h EVT_INFO %h with the queue empty", head, head_after, rule, info
        ));
  endtask

  // Write-only registers read zero, and a pop of an empty queue changes
  // nothing. Both queues must be empty, with no command outstanding.
  task automatic check_idle_queues();
    logic [31:0] value;
    bit checked;
    reg_read(REG_DOORBELL, value);
    check(value == 0, $sformatf("DOORBELL reads %h", value));
    reg_read(REG_CPL_POP, value);
    check(value == 0, $sformatf("CPL_POP reads %h", value));
    reg_read(REG_EVT_POP, value);
    check(value == 0, $sformatf("EVT_POP reads %h", value));
    reg_write(REG_CPL_POP, 32'h1);
    reg_write(REG_EVT_POP, 32'h1);
    reg_read(REG_STATUS, value);
    check(value[STATUS_CPL_LEVEL+:5] == 0 && value[STATUS_EVT_LEVEL+:5] == 0, $sformatf(
          "STATUS %h after pops of the empty queues", value));
    reg_read(REG_CPL_HEAD, value);
    check(value == 0, $sformatf("CPL_HEAD %h after a pop of the empty queue", value));
    check_empty_events(checked);
    check(checked, "an event was queued with aging off");
  endtask

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  // Every mapped offset but CONFIG and STATUS, with the value it reads after
  // reset. The write-only registers read 0.
  function automatic inv_reg_map_t reset_values(input int unsigned ports);
    inv_reg_map_t values;
    values[REG_ID]         = ID_VALUE;
    values[REG_IRQ_STATUS] = 32'h0;
    values[REG_IRQ_ENABLE] = 32'h0;
    values[REG_ERROR]      = 32'h0;
    values[REG_DB_REFUSED] = 32'h0;
    values[REG_AGE_TICK]   = 32'h0;
    values[REG_RESERVE]    = 32'h3;
    values[REG_MISS_CFG]   = 32'h0100_0100;
    values[REG_TOKEN_CFG0] = 32'h0008_0010;
    values[REG_TOKEN_CFG1] = 32'h0008_0010;
    values[REG_EVT_DROPS]  = 32'h0;
    for (logic [ADDR_W-1:0] addr = REG_CMD_CTRL; addr <= REG_CPL_POP; addr += 4) begin
      if (addr != 12'h05C) values[addr] = 32'h0;
    end
    for (logic [ADDR_W-1:0] addr = REG_EVT_HEAD; addr <= REG_EVT_POP; addr += 4) begin
      values[addr] = 32'h0;
    end
    for (int port = 0; port < int'(ports); port++) begin
      for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
        values[REG_CNT_BASE+ADDR_W'(port)*REG_CNT_STRIDE+ADDR_W'(4*idx)] = 32'h0;
      end
    end
    return values;
  endfunction

  // STATUS.ready is free, because the sweep may have ended
  task automatic check_registers(input inv_reg_map_t values, input string what);
    logic [31:0] data;
    reg_read(REG_STATUS, data);
    check((data & ~(32'h1 << STATUS_READY)) == 0, $sformatf("%s: STATUS %h", what, data));
    foreach (values[addr]) begin
      reg_read(addr, data);
      check(data == values[addr], $sformatf(
            "%s: register %h reads %h, %h expected", what, addr, data, values[addr]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  task automatic read_counters(input int unsigned port, output logic [31:0] values[NUM_COUNTERS]);
    for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
      reg_read(REG_CNT_BASE + ADDR_W'(port) * REG_CNT_STRIDE + ADDR_W'(4 * idx), values[idx]);
    end
  endtask

endmodule
