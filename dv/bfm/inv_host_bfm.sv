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
  localparam int unsigned NUM_COUNTERS = 16;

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
          cmd.profile.dst_prefix, cmd.profile.src_prefix, 1'b0, cmd.profile.field_en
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

  // The waits on a command are tasks of their own that are never inlined, so
  // that every call site shares one trigger.
  task automatic await_rung(input inv_cmd_rec rec);
    /* verilator no_inline_task */
    wait (rec.rung);
  endtask

  // A limit shorter than the command's own time-out replaces it, and 0
  // leaves it as it is.
  task automatic wait_done(input inv_cmd_rec rec, input longint limit = 0);
    /* verilator no_inline_task */
    if (limit > 0 && limit < rec.limit) rec.limit = limit;
    wait (rec.finished);
  endtask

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
    await_rung(rec);
    resp = rec.doorbell_resp;
  endtask

  task automatic send(input inv_cmd_t command, output inv_cmd_rec rec);
    rec = queue_command(command, 1'b1);
    await_rung(rec);
  endtask

  // a command whose doorbell write is offered in a given cycle, or as soon
  // after it as staging allows
  task automatic run_at(input inv_cmd_t command, input longint ring_at, output inv_cmd_rec rec);
    rec = queue_command(command, 1'b1);
    rec.ring_at = ring_at;
    wait_done(rec);
  endtask

  task automatic run(input inv_cmd_t command, output inv_cmd_rec rec);
    rec = queue_command(command, 1'b1);
    wait_done(rec);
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

  // Run and require one status, named in messages by what. With zero_data
  // set, both data words of the completion must be zero as well.
  task automatic expect_status(input inv_cmd_t command, input inv_status_e status,
                               input string what, input bit zero_data = 1'b0);
    inv_cmd_rec rec;
    run(command, rec);
    check(rec.done && rec.status == status, $sformatf(
          "%s: %s, %s expected", what, rec.done ? rec.status.name() : "no completion",
          status.name()));
    if (zero_data) begin
      check(rec.data0 == 0 && rec.data1 == 0, $sformatf(
            "%s: completion data %h %h, zero expected", what, rec.data0, rec.data1));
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
    /* verilator no_inline_task */
    inv_reg_map_t values;
    values[REG_ID]         = ID_READ;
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
      if (mapped(addr, ports)) values[addr] = 32'h0;
    end
    for (int word = 0; word < 2 * KEY_WORDS; word++) begin
      values[REG_CMD_KEY0+ADDR_W'(4*word)] = 32'h0;
    end
    for (logic [ADDR_W-1:0] addr = REG_EVT_HEAD; addr <= REG_EVT_POP; addr += 4) begin
      values[addr] = 32'h0;
    end
    for (int port = 0; port < int'(ports); port++) begin
      for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
        values[REG_CNT_BASE+ADDR_W'(port)*REG_CNT_STRIDE+ADDR_W'(4*idx)] = 32'h0;
      end
    end
    if (ports == 2) begin
      for (int offset = REG_GRAPH_CTRL; offset < ADDR_SPAN; offset += 4) begin
        logic [ADDR_W-1:0] addr;
        addr = ADDR_W'(offset);
        if (mapped(addr, ports)) values[addr] = graph_reset_value(addr);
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
  // Register map rules
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct {
    string           name;
    access_e access;
    logic [31:0]     fields;  // bits that are not reserved
  } reg_info_t;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned ADDR_SPAN = 4096;

  function automatic reg_info_t info_of(string name, access_e access, logic [31:0] fields);
    /* verilator no_inline_task */
    reg_info_t info;
    info.name   = name;
    info.access = access;
    info.fields = fields;
    return info;
  endfunction

  // the graph cause exists in the nic only
  function automatic logic [31:0] irq_fields(input int unsigned ports);
    /* verilator no_inline_task */
    return (ports == 2) ? 32'h0000_000F : 32'h0000_0007;
  endfunction

  // The register summary of the specification, offset by offset. ports is
  // the number of counter blocks, 2 in the nic and 1 in the lookup variant.
  function automatic reg_info_t reg_info(input logic [ADDR_W-1:0] addr, input int unsigned ports);
    /* verilator no_inline_task */
    int unsigned word;
    word = int'(addr[ADDR_W-1:2]);

    // global
    case (addr)
      12'h000: return info_of("ID", ACCESS_RO, 32'hFFFF_FFFF);
      12'h004: return info_of("CONFIG", ACCESS_RO, 32'h0001_FFFF);
      12'h008: return info_of("STATUS", ACCESS_RO, 32'h001F_1F07);
      12'h00C: return info_of("IRQ_STATUS", ACCESS_RO, irq_fields(ports));
      12'h010: return info_of("IRQ_ENABLE", ACCESS_RW, irq_fields(ports));
      12'h014: return info_of("ERROR", ACCESS_W1C, 32'h0000_0003);
      12'h018: return info_of("DB_REFUSED", ACCESS_RO, 32'hFFFF_FFFF);
      12'h01C: return info_of("AGE_TICK", ACCESS_RW, 32'hFFFF_FFFF);
      12'h020: return info_of("RESERVE", ACCESS_RW, 32'h0000_000F);
      12'h024: return info_of("MISS_CFG", ACCESS_RW, 32'h01FF_01FF);
      12'h028: return info_of("TOKEN_CFG0", ACCESS_RW, 32'h000F_FFFF);
      12'h02C: return info_of("TOKEN_CFG1", ACCESS_RW, 32'h000F_FFFF);
      12'h030: return info_of("EVT_DROPS", ACCESS_RO, 32'hFFFF_FFFF);

      // command staging
      12'h040: return info_of("CMD_CTRL", ACCESS_RW, 32'hFFFF_00FF);
      12'h044: return info_of("CMD_RULE", ACCESS_RW, 32'h0003_FFFF);
      12'h048: return info_of("CMD_PRIO", ACCESS_RW, 32'hFFFF_FFFF);
      12'h04C: return info_of("CMD_SLOT", ACCESS_RW, 32'h87FF_07FF);
      12'h050: return info_of("CMD_PROF", ACCESS_RW, 32'hFFFF_7FFF);
      12'h054: return info_of("CMD_SEED", ACCESS_RW, 32'hFFFF_FFFF);
      12'h058: return info_of("DOORBELL", ACCESS_WO, 32'h0);

      // queues
      12'h0C0: return info_of("CPL_HEAD", ACCESS_RO, 32'hFFFF_0FF1);
      12'h0C4: return info_of("CPL_DATA0_L", ACCESS_RO, 32'hFFFF_FFFF);
      12'h0C8: return info_of("CPL_DATA0_H", ACCESS_RO, 32'hFFFF_FFFF);
      12'h0CC: return info_of("CPL_DATA1_L", ACCESS_RO, 32'hFFFF_FFFF);
      12'h0D0: return info_of("CPL_DATA1_H", ACCESS_RO, 32'hFFFF_FFFF);
      12'h0D4: return info_of("CPL_POP", ACCESS_WO, 32'h0);
      12'h0E0: return info_of("EVT_HEAD", ACCESS_RO, 32'h0000_00F1);
      12'h0E4: return info_of("EVT_RULE", ACCESS_RO, 32'h0003_FFFF);
      12'h0E8: return info_of("EVT_INFO", ACCESS_RO, 32'hFFFF_FFFF);
      12'h0EC: return info_of("EVT_POP", ACCESS_WO, 32'h0);
      default: ;
    endcase

    // action words; ACT7 holds action bits 233:224
    if (addr[1:0] == 2'b00 && addr >= 12'h0A0 && addr <= 12'h0BC) begin
      int unsigned index;
      index = word - 12'h0A0 / 4;
      return info_of(
          $sformatf("CMD_ACT%0d", index), ACCESS_RW, (index == 7) ? 32'h0000_03FF : 32'hFFFF_FFFF
      );
    end

    // key and mask words
    if (addr[1:0] == 2'b00 && addr >= 12'h200 && addr <= 12'h27C) begin
      int unsigned index;
      index = (word - 12'h200 / 4) % 16;
      if (addr < 12'h240) return info_of($sformatf("CMD_KEY%0d", index), ACCESS_RW, 32'hFFFF_FFFF);
      return info_of($sformatf("CMD_MASK%0d", index), ACCESS_RW, 32'hFFFF_FFFF);
    end

    // counter blocks of 16 words at 0x100 and 0x140
    if (addr[1:0] == 2'b00 && addr >= 12'h100 && addr < 12'h100 + 12'(ports) * 12'h040) begin
      int unsigned port;
      int unsigned index;
      port  = (word - 12'h100 / 4) / 16;
      index = (word - 12'h100 / 4) % 16;
      if (index < NUM_COUNTERS) begin
        return info_of($sformatf("%s of port %0d", counter_name(index), port), ACCESS_RO,
                       32'hFFFF_FFFF);
      end
    end

    // parse graph, nic only
    if (ports == 2 && addr[1:0] == 2'b00) return graph_info(addr);
    return info_of($sformatf("unmapped %h", addr), ACCESS_NONE, 32'h0);
  endfunction

  // ---------------------------------------------------------------------------
  // Parse graph registers
  // ---------------------------------------------------------------------------
  localparam logic [31:0] TPID_FIELDS = 32'h0001_FFFF;
  localparam logic [31:0] STATE_A_FIELDS = 32'h1F3E_3E07;
  localparam logic [31:0] STATE_B_FIELDS = 32'h0000_FEFF;
  localparam logic [31:0] TRANS_STATE_FIELDS = 32'h8000_1F1F;
  localparam logic [31:0] TRANS_ACTION_FIELDS = 32'h0000_731F;
  localparam int unsigned GRAPH_STATES = 32;
  localparam int unsigned GRAPH_TRANSITIONS = 64;

  function automatic reg_info_t graph_info(input logic [ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    int unsigned index;
    if (addr == REG_GRAPH_CTRL) return info_of("GRAPH_CTRL", ACCESS_WO, 32'h0000_0001);
    if (addr == REG_GRAPH_STATUS) return info_of("GRAPH_STATUS", ACCESS_W1C, 32'h0000_0013);
    if (addr >= REG_TPID0 && addr < REG_TPID0 + ADDR_W'(4 * TPID_REGS)) begin
      return info_of($sformatf("TPID%0d", (addr - REG_TPID0) / 4), ACCESS_RW, TPID_FIELDS);
    end
    if (addr >= REG_STATE0_A && addr < REG_STATE0_A + ADDR_W'(STATE_STRIDE * GRAPH_STATES)) begin
      index = (addr - REG_STATE0_A) / STATE_STRIDE;
      if (addr[2] == 1'b0) begin
        return info_of($sformatf("STATE%0d_A", index), (index == 0) ? ACCESS_RO : ACCESS_RW,
                       STATE_A_FIELDS);
      end
      return info_of(
          $sformatf("STATE%0d_B", index), (index == 0) ? ACCESS_RO : ACCESS_RW, STATE_B_FIELDS
      );
    end
    if (addr >= REG_TRANS0_VALUE &&
        addr < REG_TRANS0_VALUE + ADDR_W'(TRANS_STRIDE * GRAPH_TRANSITIONS)) begin
      index = (addr - REG_TRANS0_VALUE) / TRANS_STRIDE;
      case (addr[3:2])
        2'd0: return info_of($sformatf("TRANS%0d_VALUE", index), ACCESS_RW, 32'hFFFF_FFFF);
        2'd1: return info_of($sformatf("TRANS%0d_MASK", index), ACCESS_RW, 32'hFFFF_FFFF);
        2'd2: return info_of($sformatf("TRANS%0d_STATE", index), ACCESS_RW, TRANS_STATE_FIELDS);
        default:
        return info_of($sformatf("TRANS%0d_ACTION", index), ACCESS_RW, TRANS_ACTION_FIELDS);
      endcase
    end
    return info_of($sformatf("unmapped %h", addr), ACCESS_NONE, 32'h0);
  endfunction

  function automatic logic [31:0] state_a_word(input int unsigned kind, input int unsigned look_a,
                                               input int unsigned look_b,
                                               input int unsigned length_at, input bit by_8);
    /* verilator no_inline_task */
    logic [31:0] value;
    value = '0;
    value[STATE_KIND+:3] = 3'(kind);
    value[STATE_LOOK_A+:6] = 6'(look_a);
    value[STATE_LOOK_B+:6] = 6'(look_b);
    value[STATE_LENGTH_AT+:4] = 4'(length_at);
    value[STATE_LENGTH_BY_8] = by_8;
    return value;
  endfunction

  // The reset graph register by register: Ethernet with two tags, IPv4, TCP,
  // UDP and ICMP, every other state kind skip with all fields 0, and entries
  // 4 to 63 invalid.
  function automatic logic [31:0] graph_reset_value(input logic [ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    int unsigned index;
    case (addr)
      REG_TPID0 + 12'h0: return {15'h0, 1'b1, 16'h8100};
      REG_TPID0 + 12'h4: return {15'h0, 1'b1, 16'h88A8};
      REG_STATE0_A + 12'h00: return state_a_word(7, 0, 0, 0, 1'b0);
      REG_STATE0_A + 12'h08: return state_a_word(1, 6, 8, 0, 1'b0);
      REG_STATE0_A + 12'h0C: return {16'h0, 8'd0, 8'h0F};
      REG_STATE0_A + 12'h10: return state_a_word(4, 0, 2, 0, 1'b0);
      REG_STATE0_A + 12'h14: return {16'h0, 8'd20, 8'h00};
      REG_STATE0_A + 12'h18: return state_a_word(4, 2, 0, 0, 1'b0);
      REG_STATE0_A + 12'h1C: return {16'h0, 8'd8, 8'h00};
      REG_STATE0_A + 12'h20: return state_a_word(5, 0, 0, 0, 1'b0);
      REG_STATE0_A + 12'h24: return {16'h0, 8'd4, 8'h00};
      default: ;
    endcase
    if (addr >= REG_TRANS0_VALUE && addr < REG_TRANS0_VALUE + ADDR_W'(4 * TRANS_STRIDE)) begin
      index = (addr - REG_TRANS0_VALUE) / TRANS_STRIDE;
      case (addr[3:2])
        2'd0: begin
          case (index)
            0: return 32'h0800_0000;
            1: return 32'h0000_0006;
            2: return 32'h0000_0011;
            default: return 32'h0000_0001;
          endcase
        end
        2'd1: return (index == 0) ? 32'hFFFF_0000 : 32'h1FFF_00FF;
        2'd2: return {1'b1, 18'h0, 5'h1F, 3'h0, 5'((index == 0) ? 0 : 1)};
        default: return 32'(index + 1);
      endcase
    end
    return 32'h0;
  endfunction

  function automatic bit mapped(input logic [ADDR_W-1:0] addr, input int unsigned ports);
    /* verilator no_inline_task */
    return reg_info(addr, ports).access != ACCESS_NONE;
  endfunction

  function automatic string reg_name(input logic [ADDR_W-1:0] addr, input int unsigned ports);
    /* verilator no_inline_task */
    return reg_info(addr, ports).name;
  endfunction

  // every mapped offset with the value of the specification after reset
  // and the sweep, with no command, completion or event in the block
  function automatic inv_reg_map_t idle_values(input int unsigned ports,
                                               input logic [31:0] config_value);
    /* verilator no_inline_task */
    inv_reg_map_t values;
    for (int offset = 0; offset < ADDR_SPAN; offset += 4) begin
      if (mapped(ADDR_W'(offset), ports)) values[ADDR_W'(offset)] = 32'h0;
    end
    values[12'h000] = ID_READ;
    values[12'h004] = config_value;
    values[12'h008] = 32'h0000_0001;
    values[12'h020] = 32'h0000_0003;
    values[12'h024] = 32'h0100_0100;
    values[12'h028] = 32'h0008_0010;
    values[12'h02C] = 32'h0008_0010;
    if (ports == 2) begin
      for (int offset = REG_GRAPH_CTRL; offset < ADDR_SPAN; offset += 4) begin
        logic [ADDR_W-1:0] addr;
        addr = ADDR_W'(offset);
        if (mapped(addr, ports)) values[addr] = graph_reset_value(addr);
      end
    end
    return values;
  endfunction

  // Accesses marked odd carry random address bits 1:0, strobes and
  // protection bits, never all three as usual. The others are aligned,
  // with every strobe set and the protection bits 0.
  task automatic odd_attributes(input bit odd, input inv_rng rng, output logic [1:0] low,
                                output logic [3:0] strb, output logic [2:0] prot);
    low  = 2'b00;
    strb = 4'hF;
    prot = 3'b000;
    if (odd) begin
      low  = 2'(rng.next());
      strb = 4'(rng.next());
      prot = 3'(rng.next());
      if (low == 2'b00 && strb == 4'hF && prot == 3'b000) begin
        low  = 2'b11;
        strb = 4'h0;
      end
    end
  endtask

  task automatic rule_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, input bit odd,
                            input inv_rng rng, input logic [1:0] want, input string what);
    logic [1:0] low;
    logic [3:0] strb;
    logic [2:0] prot;
    logic [1:0] resp;
    odd_attributes(odd, rng, low, strb, prot);
    u_master.write_attr(addr | ADDR_W'(low), data, strb, prot, resp);
    check(resp == want, $sformatf(
          "%s: write %h to %h, wstrb %h awprot %0d: response %0d, %0d expected",
          what,
          data,
          addr | ADDR_W'(low),
          strb,
          prot,
          resp,
          want
          ));
  endtask

  task automatic rule_read(input logic [ADDR_W-1:0] addr, input bit odd, input inv_rng rng,
                           output logic [31:0] data, output logic [1:0] resp,
                           output logic [ADDR_W-1:0] sent, output logic [2:0] prot);
    logic [1:0] low;
    logic [3:0] strb;
    odd_attributes(odd, rng, low, strb, prot);
    sent = addr | ADDR_W'(low);
    u_master.read_attr(sent, prot, data, resp);
  endtask

  // Every offset of the 12-bit space is read once. A mapped offset returns
  // its expected value with OKAY, an unmapped one 0 with SLVERR.
  task automatic sweep_reads(input inv_reg_map_t expected, input int unsigned ports, input bit odd,
                             input inv_rng rng, input string what);
    for (int offset = 0; offset < ADDR_SPAN; offset += 4) begin
      reg_info_t info;
      logic [ADDR_W-1:0] addr;
      logic [ADDR_W-1:0] sent;
      logic [31:0] data;
      logic [1:0] resp;
      logic [2:0] prot;
      addr = ADDR_W'(offset);
      info = reg_info(addr, ports);
      rule_read(addr, odd, rng, data, resp, sent, prot);
      if (info.access == ACCESS_NONE) begin
        check(resp == RESP_SLVERR && data == 32'h0, $sformatf(
              "%s: read of unmapped %h, arprot %0d: %h with response %0d, 0 with SLVERR expected",
              what,
              sent,
              prot,
              data,
              resp
              ));
      end else begin
        check(resp == RESP_OKAY && data == expected[addr], $sformatf(
              "%s: read of %s at %h, arprot %0d: %h with response %0d, %h with OKAY expected",
              what,
              info.name,
              sent,
              prot,
              data,
              resp,
              expected[addr]
              ));
      end
    end
  endtask

  // every mapped offset, read aligned; reserved bits must read 0
  task automatic read_mapped(input int unsigned ports, output inv_reg_map_t values,
                             input string what);
    values.delete();
    for (int offset = 0; offset < ADDR_SPAN; offset += 4) begin
      reg_info_t info;
      logic [31:0] data;
      info = reg_info(ADDR_W'(offset), ports);
      if (info.access == ACCESS_NONE) continue;
      reg_read(ADDR_W'(offset), data);
      check((data & ~info.fields) == 0, $sformatf(
            "%s: %s reads %h, reserved bits set", what, info.name, data));
      values[ADDR_W'(offset)] = data;
    end
  endtask

  task automatic compare_mapped(input inv_reg_map_t expected, input int unsigned ports,
                                input string what);
    inv_reg_map_t values;
    read_mapped(ports, values, what);
    foreach (expected[addr]) begin
      string name;
      name = reg_info(addr, ports).name;
      check(values.exists(addr) && values[addr] == expected[addr], $sformatf(
            "%s: %s reads %h, %h expected", what, name, values[addr], expected[addr]));
    end
  endtask

  // Each read-write register takes a set of patterns, written and read back
  // with random low address bits, strobes and protection bits. It must keep
  // exactly its field bits, and no other register may change.
  //
  // The graph registers are many, so the whole map is compared after every
  // 32 of them instead of after each. Their last patterns are random, so a
  // write that lands on another graph register is still seen.
  task automatic check_read_write(input int unsigned ports, input inv_rng rng,
                                  ref inv_reg_map_t expected);
    int unsigned graph_written;
    graph_written = 0;
    for (int offset = 0; offset < ADDR_SPAN; offset += 4) begin
      reg_info_t info;
      logic [ADDR_W-1:0] addr;
      logic [31:0] patterns[$];
      addr = ADDR_W'(offset);
      info = reg_info(addr, ports);
      if (info.access != ACCESS_RW) continue;
      patterns.push_back(32'hFFFF_FFFF);
      patterns.push_back(32'h0000_0000);
      patterns.push_back(32'hA5A5_A5A5);
      patterns.push_back(32'h5A5A_5A5A);
      patterns.push_back(rng.next());
      patterns.push_back(rng.next());
      foreach (patterns[idx]) begin
        logic [ADDR_W-1:0] sent;
        logic [31:0] data;
        logic [1:0] resp;
        logic [2:0] prot;
        rule_write(addr, patterns[idx], idx != 0, rng, RESP_OKAY, info.name);
        rule_read(addr, idx != 0, rng, data, resp, sent, prot);
        check(resp == RESP_OKAY && data == (patterns[idx] & info.fields), $sformatf(
              "%s at %h, arprot %0d, after a write of %h: %h with response %0d, %h expected",
              info.name,
              sent,
              prot,
              patterns[idx],
              data,
              resp,
              patterns[idx] & info.fields
              ));
        expected[addr] = patterns[idx] & info.fields;
      end
      if (addr >= REG_GRAPH_CTRL) begin
        graph_written++;
        if (graph_written % 32 != 0) continue;
      end
      compare_mapped(expected, ports, $sformatf("after writes to %s", info.name));
    end
    if (graph_written % 32 != 0) compare_mapped(expected, ports, "after the graph writes");
  endtask

  // Writes to read-only registers answer OKAY and change nothing. Each
  // takes the complement of its value, then all ones.
  task automatic check_read_only(input int unsigned ports, input inv_rng rng,
                                 input inv_reg_map_t expected);
    for (int offset = 0; offset < ADDR_SPAN; offset += 4) begin
      reg_info_t info;
      logic [ADDR_W-1:0] addr;
      addr = ADDR_W'(offset);
      info = reg_info(addr, ports);
      if (info.access != ACCESS_RO) continue;
      rule_write(addr, ~expected[addr], 1'b1, rng, RESP_OKAY, info.name);
      rule_write(addr, 32'hFFFF_FFFF, 1'b0, rng, RESP_OKAY, info.name);
      compare_mapped(expected, ports, $sformatf("after writes to %s", info.name));
    end
  endtask

  // Writes to unmapped offsets answer SLVERR and change nothing.
  task automatic check_unmapped_writes(input int unsigned ports, input inv_rng rng,
                                       input inv_reg_map_t expected);
    int unsigned count;
    count = 0;
    for (int offset = 0; offset < ADDR_SPAN; offset += 4) begin
      if (mapped(ADDR_W'(offset), ports)) continue;
      rule_write(ADDR_W'(offset), rng.next(), rng.chance(50), rng, RESP_SLVERR, "unmapped");
      count++;
      if (count % 64 == 0) begin
        compare_mapped(expected, ports, $sformatf("after unmapped writes up to %h", offset));
      end
    end
    compare_mapped(expected, ports, "after every unmapped write");
  endtask

  // The staging registers keep their values after a doorbell. Opcode 15,
  // with random tag, bank and clear, completes BAD_ARG and changes nothing.
  // The doorbell and the pop carry random low address bits, strobes and
  // protection bits. The poller must be off and no command outstanding.
  task automatic check_doorbell_staging(input int unsigned ports, input inv_rng rng,
                                        ref inv_reg_map_t expected);
    logic [31:0] ctrl;
    logic [31:0] head;
    logic [31:0] want;
    logic [31:0] data;
    longint start;
    ctrl = (rng.next() & 32'hFFFF_00F0) | 32'h0000_000F;
    rule_write(12'h040, ctrl | 32'h0000_FF00, 1'b1, rng, RESP_OKAY, "CMD_CTRL");
    expected[12'h040] = ctrl;
    rule_write(12'h058, rng.next(), 1'b1, rng, RESP_OKAY, "DOORBELL");
    start = cycle_i;
    do reg_read(12'h0C0, head); while (!head[0] && cycle_i - start < 4000);
    want = {ctrl[31:16], 4'h0, 4'd5, 4'hF, 4'h1};
    check(head == want, $sformatf(
          "CPL_HEAD after a doorbell of opcode 15: %h, %h expected", head, want));
    for (logic [ADDR_W-1:0] addr = 12'h0C4; addr <= 12'h0D0; addr += 4) begin
      reg_read(addr, data);
      check(data == 32'h0, $sformatf(
            "%s of a BAD_ARG completion: %h", reg_info(addr, ports).name, data));
    end
    reg_read(12'h008, data);
    check(data == 32'h0000_0101, $sformatf("STATUS %h with one completion queued", data));
    rule_write(12'h0D4, rng.next(), 1'b1, rng, RESP_OKAY, "CPL_POP");
    reg_read(12'h0C0, head);
    check(head == 32'h0, $sformatf("CPL_HEAD %h after the pop", head));
    compare_mapped(expected, ports, "after a doorbell");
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
