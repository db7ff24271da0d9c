// =============================================================================
// tb_parse_graph.sv : parse graph registers and commits against a model
// =============================================================================

`timescale 1ns / 1ps

module tb_parse_graph
  import inv_parse_pkg::*;
  import inv_tb_pkg::*;
;

  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned PORTS = inv_pkg::NUM_PORTS;
  localparam int unsigned STATES = 32;
  localparam int unsigned TRANSITIONS = 64;

  // ===========================================================================
  // Register map of the parse graph, as the register tables give it
  // ===========================================================================

  localparam logic [11:0] A_CTRL = 12'h280;
  localparam logic [11:0] A_STATUS = 12'h284;
  localparam logic [11:0] A_TPID0 = 12'h290;
  localparam logic [11:0] A_STATE0 = 12'h400;
  localparam logic [11:0] A_TRANS0 = 12'h800;

  // bits that a register keeps: reserved bits and bit 0 of the even fields
  // read 0
  localparam logic [31:0] TPID_BITS = 32'h0001_FFFF;
  localparam logic [31:0] STATE_A_BITS = 32'h1F3E_3E07;
  localparam logic [31:0] STATE_B_BITS = 32'h0000_FEFF;
  localparam logic [31:0] TRANS_STATE_BITS = 32'h8000_1F1F;
  localparam logic [31:0] TRANS_ACTION_BITS = 32'h0000_731F;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ===========================================================================
  // Clock, reset, AXI4-Lite slave and the unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                                                  awvalid;
  logic                                                  awready;
  logic             [            11:0]                   awaddr;
  logic                                                  wvalid;
  logic                                                  wready;
  logic             [            31:0]                   wdata;
  logic                                                  bvalid;
  logic                                                  bready;
  logic             [             1:0]                   bresp;
  logic                                                  arvalid;
  logic                                                  arready;
  logic             [            11:0]                   araddr;
  logic                                                  rvalid;
  logic                                                  rready;
  logic             [            31:0]                   rdata;
  logic             [             1:0]                   rresp;

  logic                                                  wr_valid;
  logic             [            11:0]                   wr_addr;
  logic             [            31:0]                   wr_data;
  logic                                                  wr_error;
  logic             [            11:0]                   rd_addr;
  logic             [            31:0]                   rd_data;
  logic                                                  rd_error;
  logic                                                  done;
  logic             [       PORTS-1:0][GRAPH_COPIES-1:0] busy;
  logic                                                  copy;
  inv_parse_graph_t [GRAPH_COPIES-1:0]                   graph;

  inv_ctrl_axil u_axil (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .wr_valid_o      (wr_valid),
      .wr_addr_o       (wr_addr),
      .wr_data_o       (wr_data),
      .wr_error_i      (wr_error),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data),
      .rd_error_i      (rd_error)
  );

  inv_parse_graph u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .reg_wr_valid_i(wr_valid),
      .reg_wr_addr_i (wr_addr),
      .reg_wr_data_i (wr_data),
      .reg_wr_error_o(wr_error),
      .reg_rd_addr_i (rd_addr),
      .reg_rd_data_o (rd_data),
      .reg_rd_error_o(rd_error),
      .done_o        (done),
      .busy_i        (busy),
      .copy_o        (copy),
      .graph_o       (graph)
  );

  `include "tb_checks.svh"

  function automatic void check_eq(input logic [63:0] got, input logic [63:0] want,
                                   input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endfunction

  // ===========================================================================
  // Model: register images of both copies
  // ===========================================================================

  typedef struct {
    logic [31:0] tpid[4];
    logic [31:0] state_a[STATES];
    logic [31:0] state_b[STATES];
    logic [31:0] trans[TRANSITIONS][4];
  } image_t;

  image_t      image       [2];
  bit          m_copy;
  bit          m_pending;
  bit          m_done;
  int unsigned commits;
  int unsigned completions;
  int unsigned refusals;

  // reset graph: Ethernet, IPv4 with options and fragments, TCP, UDP, ICMP
  function automatic image_t reset_image();
    image_t img;
    foreach (img.tpid[idx]) img.tpid[idx] = 32'h0;
    foreach (img.state_a[idx]) begin
      img.state_a[idx] = 32'h0;
      img.state_b[idx] = 32'h0;
    end
    foreach (img.trans[idx, word]) img.trans[idx][word] = 32'h0;
    img.tpid[0]    = {15'd0, 1'b1, 16'h8100};
    img.tpid[1]    = {15'd0, 1'b1, 16'h88A8};
    // state: kind, look_a, look_b, length_at, length_by_8 / length_mask, length_base
    img.state_a[0] = state_a(7, 0, 0, 0, 0);
    img.state_a[1] = state_a(1, 6, 8, 0, 0);
    img.state_b[1] = state_b(8'h0F, 0);
    img.state_a[2] = state_a(4, 0, 2, 0, 0);
    img.state_b[2] = state_b(8'h00, 20);
    img.state_a[3] = state_a(4, 2, 0, 0, 0);
    img.state_b[3] = state_b(8'h00, 8);
    img.state_a[4] = state_a(5, 0, 0, 0, 0);
    img.state_b[4] = state_b(8'h00, 4);
    img.trans[0]   = '{32'h0800_0000, 32'hFFFF_0000, trans_state(1, 0, 5'h1F), 32'd1};
    img.trans[1]   = '{32'h0000_0006, 32'h1FFF_00FF, trans_state(1, 1, 5'h1F), 32'd2};
    img.trans[2]   = '{32'h0000_0011, 32'h1FFF_00FF, trans_state(1, 1, 5'h1F), 32'd3};
    img.trans[3]   = '{32'h0000_0001, 32'h1FFF_00FF, trans_state(1, 1, 5'h1F), 32'd4};
    return img;
  endfunction

  function automatic logic [31:0] state_a(input int kind, input int look_a, input int look_b,
                                          input int length_at, input int length_by_8);
    return (32'(kind) << 0) | (32'(look_a) << 8) | (32'(look_b) << 16) | (32'(length_at) << 24)
        | (32'(length_by_8) << 28);
  endfunction

  function automatic logic [31:0] state_b(input logic [7:0] length_mask, input int length_base);
    return 32'(length_mask) | (32'(length_base) << 8);
  endfunction

  function automatic logic [31:0] trans_state(input bit valid, input int value, input int mask);
    return (32'(valid) << 31) | (32'(mask) << 8) | 32'(value);
  endfunction

  // what the parse stages see of an image: offsets and the base length in
  // words, and every transition carrying the entry of its next state
  function automatic inv_parse_state_t entry_of(input image_t img, input int unsigned state);
    inv_parse_state_t entry;
    logic [31:0] a;
    logic [31:0] b;
    a                 = img.state_a[state];
    b                 = img.state_b[state];
    entry.kind        = inv_header_kind_e'(a[2:0]);
    entry.look_a      = 5'(a[13:8] >> 1);
    entry.look_b      = 5'(a[21:16] >> 1);
    entry.length_at   = a[27:24];
    entry.length_by_8 = a[28];
    entry.length_mask = b[7:0];
    entry.length_base = 7'(b[15:8] >> 1);
    return entry;
  endfunction

  function automatic inv_parse_graph_t graph_of(input image_t img);
    inv_parse_graph_t result;
    for (int idx = 0; idx < 4; idx++) begin
      result.tpid[idx]        = img.tpid[idx][15:0];
      result.tpid_enable[idx] = img.tpid[idx][16];
    end
    for (int idx = 0; idx < TRANSITIONS; idx++) begin
      logic [31:0] state_word;
      logic [31:0] action_word;
      state_word                          = img.trans[idx][2];
      action_word                         = img.trans[idx][3];
      result.trans[idx].valid             = state_word[31];
      result.trans[idx].value.state       = state_word[4:0];
      result.trans[idx].mask.state        = state_word[12:8];
      result.trans[idx].value.lookahead   = img.trans[idx][0];
      result.trans[idx].mask.lookahead    = img.trans[idx][1];
      result.trans[idx].action.next_state = action_word[4:0];
      result.trans[idx].action.last       = action_word[8];
      result.trans[idx].action.malformed  = action_word[9];
      result.trans[idx].action.user       = action_word[14:12];
      result.trans[idx].action.next       = entry_of(img, action_word[4:0]);
    end
    return result;
  endfunction

  typedef enum int {
    R_UNMAPPED,
    R_CTRL,
    R_STATUS,
    R_TPID,
    R_STATE,
    R_TRANS
  } reg_kind_e;

  function automatic reg_kind_e kind_of(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word == A_CTRL) return R_CTRL;
    if (word == A_STATUS) return R_STATUS;
    if (word >= A_TPID0 && word < A_TPID0 + 16) return R_TPID;
    if (word >= A_STATE0 && word < A_STATE0 + 8 * STATES) return R_STATE;
    if (word >= A_TRANS0 && word < A_TRANS0 + 16 * TRANSITIONS) return R_TRANS;
    return R_UNMAPPED;
  endfunction

  // the graph written last: during a pending commit the committed one
  function automatic int read_copy();
    return m_pending ? int'(m_copy) : int'(!m_copy);
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] addr, output bit error);
    int unsigned index;
    image_t      img;
    img   = image[read_copy()];
    error = 1'b0;
    case (kind_of(
        addr
    ))
      R_CTRL:   return 32'h0;
      R_STATUS: return {27'd0, m_copy, 2'b00, m_done, m_pending};
      R_TPID:   return img.tpid[addr[3:2]];
      R_STATE: begin
        index = 32'(addr[7:3]);
        return addr[2] ? img.state_b[index] : img.state_a[index];
      end
      R_TRANS:  return img.trans[addr[9:4]][addr[3:2]];
      default: begin
        error = 1'b1;
        return 32'h0;
      end
    endcase
  endfunction

  function automatic bit model_write_error(input logic [11:0] addr, input logic [31:0] data);
    reg_kind_e kind;
    kind = kind_of(addr);
    if (kind == R_UNMAPPED) return 1'b1;
    if (m_pending && kind inside {R_TPID, R_STATE, R_TRANS}) return 1'b1;
    if (m_pending && kind == R_CTRL && data[0]) return 1'b1;
    return 1'b0;
  endfunction

  // one write and the completion test of one cycle, as of the next edge
  function automatic void model_cycle(input bit write, input logic [11:0] addr,
                                      input logic [31:0] data, input bit old_busy);
    bit complete;
    bit clear;
    int shadow;
    complete = m_pending && !old_busy;
    clear    = 1'b0;
    shadow   = int'(!m_copy);
    if (write && model_write_error(addr, data)) begin
      refusals++;
    end else if (write) begin
      case (kind_of(
          addr
      ))
        R_CTRL: begin
          if (data[0]) begin
            m_copy    = !m_copy;
            m_pending = 1'b1;
            commits++;
          end
        end
        R_STATUS: clear = data[1];
        R_TPID:   image[shadow].tpid[addr[3:2]] = data & TPID_BITS;
        R_STATE: begin
          // state 0 is read-only
          if (addr[7:3] != 0) begin
            if (addr[2]) image[shadow].state_b[addr[7:3]] = data & STATE_B_BITS;
            else image[shadow].state_a[addr[7:3]] = data & STATE_A_BITS;
          end
        end
        R_TRANS: begin
          case (addr[3:2])
            2'd0: image[shadow].trans[addr[9:4]][0] = data;
            2'd1: image[shadow].trans[addr[9:4]][1] = data;
            2'd2: image[shadow].trans[addr[9:4]][2] = data & TRANS_STATE_BITS;
            default: image[shadow].trans[addr[9:4]][3] = data & TRANS_ACTION_BITS;
          endcase
        end
        default:  ;
      endcase
    end
    if (complete) begin
      image[int'(!m_copy)] = image[int'(m_copy)];
      m_pending            = 1'b0;
      completions++;
    end
    m_done = (m_done && !clear) || complete;
  endfunction

  function automatic void model_reset();
    image[0]  = reset_image();
    image[1]  = reset_image();
    m_copy    = 1'b0;
    m_pending = 1'b0;
    m_done    = 1'b0;
  endfunction

  // ===========================================================================
  // AXI4-Lite master, one access at a time
  // ===========================================================================

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [1:0]  resp;
    bit          check_data;
    bit          model_resp;
  } reg_op_t;

  reg_op_t            ops           [$];
  reg_op_t            cur_op;
  bit                 op_busy;
  int unsigned        op_cycles;
  bit                 aw_done;
  bit                 w_done;
  bit                 ar_done;
  int unsigned        ready_percent;
  logic        [31:0] last_read;

  function automatic void axi_drive();
    if (!op_busy && ops.size() != 0) begin
      cur_op    = ops.pop_front();
      op_busy   = 1'b1;
      op_cycles = 0;
      aw_done   = 1'b0;
      w_done    = 1'b0;
      ar_done   = 1'b0;
    end
    awvalid = op_busy && cur_op.write && !aw_done;
    awaddr  = awvalid ? (cur_op.addr | 12'($urandom_range(3))) : 12'hFFF;
    wvalid  = op_busy && cur_op.write && !w_done && (aw_done || $urandom_range(1) == 0);
    wdata   = wvalid ? cur_op.data : 32'hDEAD_BEEF;
    bready  = $urandom_range(99) < ready_percent;
    arvalid = op_busy && !cur_op.write && !ar_done;
    araddr  = arvalid ? (cur_op.addr | 12'($urandom_range(3))) : 12'hFFF;
    rready  = $urandom_range(99) < ready_percent;
  endfunction

  function automatic void axi_sample();
    if (awvalid && awready) aw_done = 1'b1;
    if (wvalid && wready) w_done = 1'b1;
    if (bvalid && bready) begin
      if (!(op_busy && cur_op.write && aw_done && w_done)) begin
        fail("write response without a write");
      end else begin
        if (!cur_op.model_resp) begin
          check_eq(64'(bresp), 64'(cur_op.resp), $sformatf("write response of 0x%03h", cur_op.addr
                   ));
        end else begin
          fail("write response before the write reached the unit");
        end
        op_busy = 1'b0;
      end
    end
    if (arvalid && arready) ar_done = 1'b1;
    if (rvalid && rready) begin
      if (!(op_busy && !cur_op.write && ar_done)) begin
        fail("read response without a read");
      end else begin
        // a response left open is that of the read port, checked every cycle
        if (!cur_op.model_resp) begin
          check_eq(64'(rresp), 64'(cur_op.resp), $sformatf("read response of 0x%03h", cur_op.addr));
        end
        if (cur_op.check_data) begin
          check_eq(64'(rdata), 64'(cur_op.data), $sformatf("register 0x%03h", cur_op.addr));
        end
        last_read = rdata;
        op_busy   = 1'b0;
      end
    end
    if (op_busy) begin
      op_cycles++;
      if (op_cycles == 200) fail($sformatf("access to 0x%03h got no response", cur_op.addr));
    end
  endfunction

  function automatic void q_write(input logic [11:0] addr, input logic [31:0] data,
                                  input logic [1:0] resp = OKAY);
    ops.push_back('{write: 1'b1, addr: addr, data: data, resp: resp, check_data: 1'b0,
                  model_resp: 1'b0});
  endfunction

  function automatic void q_read(input logic [11:0] addr, input logic [31:0] want,
                                 input logic [1:0] resp = OKAY);
    ops.push_back('{write: 1'b0, addr: addr, data: want, resp: resp, check_data: 1'b1,
                  model_resp: 1'b0});
  endfunction

  // a read whose value the per-cycle model check covers
  function automatic void q_peek(input logic [11:0] addr);
    ops.push_back('{write: 1'b0, addr: addr, data: '0, resp: OKAY, check_data: 1'b0,
                  model_resp: 1'b1});
  endfunction

  // ===========================================================================
  // Busy of the parse stages
  // ===========================================================================

  // Frames hold the copy they took; after a commit the old copy stays busy
  // on each port for hold_old[port] cycles, a test may hold it longer.
  int unsigned hold_old            [PORTS];
  bit          hold_forever        [PORTS];
  int unsigned active_busy_percent;

  bit          release_on_write;

  function automatic void busy_drive();
    busy = '0;
    if (!rst_n) return;
    // port 0 lets go of the old copy in the cycle in which a write reaches
    // the unit
    if (release_on_write && wr_valid) begin
      hold_forever[0]  = 1'b0;
      release_on_write = 1'b0;
    end
    for (int port = 0; port < PORTS; port++) begin
      busy[port][m_copy] = $urandom_range(99) < active_busy_percent;
      if (m_pending && (hold_forever[port] || hold_old[port] != 0)) busy[port][!m_copy] = 1'b1;
    end
  endfunction

  function automatic void busy_sample();
    for (int port = 0; port < PORTS; port++) begin
      if (hold_old[port] != 0) hold_old[port]--;
    end
  endfunction

  // ===========================================================================
  // Per-cycle checks against the model
  // ===========================================================================

  bit          copy_prev;
  bit          bvalid_prev;
  bit          commit_in_flight;
  int unsigned flips;
  int unsigned slow_checks;

  function automatic void compare_state();
    bit          error;
    logic [31:0] want;
    check_eq(64'(copy), 64'(m_copy), "copy_o");
    check_eq(64'(done), 64'(m_done), "done_o");
    check(graph[m_copy] == graph_of(image[m_copy]), "graph_o of the active copy");
    check(graph[!m_copy] == graph_of(image[!m_copy]), "graph_o of the other copy");
    want = model_read(rd_addr, error);
    check_eq(64'({rd_error, error ? 32'h0 : rd_data}), 64'({error, want}), $sformatf(
             "read port at 0x%03h", rd_addr));
  endfunction

  // the copy flips exactly in the cycle in which bvalid of the commit rises
  function automatic void check_flip();
    bit rose;
    rose = bvalid && !bvalid_prev;
    if (copy != copy_prev) begin
      flips++;
      check(rose && commit_in_flight, "copy_o changed outside the rise of a commit's bvalid");
    end else if (rose && commit_in_flight) begin
      fail("bvalid of a commit rose without a copy change");
    end
    if (rose) commit_in_flight = 1'b0;
    copy_prev   = copy;
    bvalid_prev = bvalid;
  endfunction

  function automatic void unit_sample();
    bit old_busy;
    compare_state();
    check_flip();
    old_busy = 1'b0;
    for (int port = 0; port < PORTS; port++) old_busy |= busy[port][!m_copy];
    if (wr_valid) begin
      check_eq(64'(wr_error), 64'(model_write_error(wr_addr, wr_data)), $sformatf(
               "write error of 0x%03h", wr_addr));
      if (op_busy && cur_op.write && cur_op.model_resp) begin
        cur_op.resp       = model_write_error(wr_addr, wr_data) ? SLVERR : OKAY;
        cur_op.model_resp = 1'b0;
      end
      commit_in_flight = (kind_of(wr_addr) == R_CTRL) && wr_data[0] && !m_pending;
    end
    model_cycle(wr_valid, wr_addr, wr_data, old_busy);
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  `include "tb_cycles.svh"

  bit in_reset_checks;

  always begin
    start_cycle();
    axi_drive();
    busy_drive();
    #1;
    if (rst_n) begin
      axi_sample();
      unit_sample();
      busy_sample();
    end else if (in_reset_checks) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid, "AXI4-Lite active in reset");
      check(!done && !copy, "graph outputs in reset");
      copy_prev   = copy;
      bvalid_prev = 1'b0;
    end
    end_cycle();
  end

  task automatic wait_ops();
    while (ops.size() != 0 || op_busy) step();
  endtask

  // ===========================================================================
  // Access lists
  // ===========================================================================

  function automatic logic [11:0] tpid_addr(input int idx);
    return A_TPID0 + 12'(4 * idx);
  endfunction

  function automatic logic [11:0] state_addr(input int idx, input bit b);
    return A_STATE0 + 12'(8 * idx + (b ? 4 : 0));
  endfunction

  function automatic logic [11:0] trans_addr(input int idx, input int word);
    return A_TRANS0 + 12'(16 * idx + 4 * word);
  endfunction

  // every graph register read against the image that the reads return
  function automatic void q_read_all(input image_t img);
    for (int idx = 0; idx < 4; idx++) q_read(tpid_addr(idx), img.tpid[idx]);
    for (int idx = 0; idx < STATES; idx++) begin
      q_read(state_addr(idx, 0), img.state_a[idx]);
      q_read(state_addr(idx, 1), img.state_b[idx]);
    end
    for (int idx = 0; idx < TRANSITIONS; idx++) begin
      for (int word = 0; word < 4; word++) q_read(trans_addr(idx, word), img.trans[idx][word]);
    end
  endfunction

  // a random write to a TPID, state or transition register, with reserved
  // bits set; the model decides what it changes
  function automatic void q_random_write();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 10) q_write(tpid_addr($urandom_range(3)), $urandom, OKAY);
    else if (roll < 45)
      q_write(state_addr($urandom_range(STATES - 1), $urandom_range(1)), $urandom);
    else if (roll < 75) begin
      q_write(trans_addr($urandom_range(TRANSITIONS - 1), 3), $urandom);
    end else begin
      q_write(trans_addr($urandom_range(TRANSITIONS - 1), $urandom_range(2)), $urandom);
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // every register after reset, and the unmapped offsets of the window
  task automatic test_reset_values();
    image_t reset_img;
    reset_img = reset_image();
    q_read(A_STATUS, 32'h0);
    q_read(A_CTRL, 32'h0);
    q_read_all(reset_img);
    wait_ops();
    check(graph[0] == graph_of(reset_img) && graph[1] == graph_of(reset_img),
          "both copies hold the reset graph");
    for (logic [11:0] addr = 12'h288; addr < 12'h290; addr += 4) begin
      q_read(addr, 32'h0, SLVERR);
      q_write(addr, $urandom, SLVERR);
    end
    for (logic [11:0] addr = 12'h2A0; addr < 12'h300; addr += 4) begin
      q_read(addr, 32'h0, SLVERR);
      q_write(addr, $urandom, SLVERR);
    end
    // state 0 is read-only: a write is ignored with OKAY
    q_write(state_addr(0, 0), 32'hFFFF_FFF0);
    q_write(state_addr(0, 1), 32'hFFFF_FFFF);
    q_read(state_addr(0, 0), 32'h7);
    q_read(state_addr(0, 1), 32'h0);
    // GRAPH_CTRL and GRAPH_STATUS ignore a write of 0
    q_write(A_CTRL, 32'hFFFF_FFFE);
    q_write(A_STATUS, 32'hFFFF_FFFD);
    q_read(A_STATUS, 32'h0);
    q_read_all(reset_img);
    wait_ops();
  endtask

  // random writes read back with reserved bits cleared; the copy in use
  // does not change
  task automatic test_write_read();
    for (int round = 0; round < 600; round++) begin
      q_random_write();
      if (round % 7 == 0) q_peek(state_addr($urandom_range(STATES - 1), $urandom_range(1)));
      if (round % 5 == 0) q_peek(trans_addr($urandom_range(TRANSITIONS - 1), $urandom_range(3)));
    end
    wait_ops();
    q_read_all(image[read_copy()]);
    wait_ops();
    check(graph[0] == graph_of(reset_image()), "the copy in use kept the reset graph");
  endtask

  // folded entries follow the state table whichever is written first
  task automatic test_fold_order();
    logic [31:0] entry_a;
    logic [31:0] entry_b;
    // transition first, then its state
    q_write(trans_addr(10, 3), 32'h0000_0007);
    q_write(trans_addr(11, 3), 32'h0000_0007);
    q_write(state_addr(7, 0), state_a(2, 6, 0, 0, 0));
    q_write(state_addr(7, 1), state_b(8'h00, 40));
    // state first, then the transition
    q_write(state_addr(9, 0), state_a(0, 0, 0, 1, 1));
    q_write(state_addr(9, 1), state_b(8'hFF, 8));
    q_write(trans_addr(12, 3), 32'h0000_1109);
    // a rewritten state reaches both of its transitions
    q_write(state_addr(7, 0), state_a(6, 62, 60, 15, 1));
    // a transition moved from state 7 to state 9 and back to 0
    q_write(trans_addr(11, 3), 32'h0000_0009);
    q_write(trans_addr(10, 3), 32'h0000_0000);
    // state 1 of the reset graph rewritten under entry 0
    q_write(state_addr(1, 1), state_b(8'h0F, 2));
    wait_ops();
    entry_a = state_a(6, 62, 60, 15, 1);
    entry_b = state_b(8'h00, 40);
    check(image[1].state_a[7] == entry_a && image[1].state_b[7] == entry_b,
          "test setup: model state 7");
    // random writes of both kinds in any order, then a commit
    for (int round = 0; round < 400; round++) begin
      if ($urandom_range(1) == 0) begin
        q_write(state_addr($urandom_range(1, 7), $urandom_range(1)), $urandom);
      end else begin
        q_write(trans_addr($urandom_range(TRANSITIONS - 1), 3), $urandom & 32'h0000_7107);
      end
    end
    q_write(A_CTRL, 32'h1);
    wait_ops();
    run_cycles(4);
    q_read(A_STATUS, 32'h0000_0012);
    q_read_all(image[read_copy()]);
    wait_ops();
  endtask

  // a commit held by one busy port: refused writes, then completion
  task automatic test_commit_busy();
    for (int port = 0; port < PORTS; port++) begin
      image_t committed;
      int unsigned start;
      for (int round = 0; round < 40; round++) q_random_write();
      wait_ops();
      hold_forever[port] = 1'b1;
      q_write(A_CTRL, 32'h1);
      wait_ops();
      run_cycles(30);
      check(m_pending, "test setup: commit pending");
      q_read(A_STATUS, {27'd0, m_copy, 2'b00, 1'b0, 1'b1});
      committed = image[m_copy];
      // refused during the commit, nothing changes
      q_write(tpid_addr(2), 32'h1_9100, SLVERR);
      q_write(state_addr(5, 0), 32'h1, SLVERR);
      q_write(state_addr(0, 1), 32'h1, SLVERR);
      q_write(trans_addr(20, 0), 32'h1234_5678, SLVERR);
      q_write(trans_addr(20, 3), 32'h0000_0005, SLVERR);
      q_write(A_CTRL, 32'h1, SLVERR);
      // allowed during the commit
      q_write(A_CTRL, 32'h0);
      q_write(A_STATUS, 32'h2);
      q_read_all(committed);
      q_read(12'h300, 32'h0, SLVERR);
      wait_ops();
      check(m_pending && !done, "commit still pending while the old copy is busy");
      // release: completes in the cycle after the busy port lets go
      hold_forever[port] = 1'b0;
      start = completions;
      step();
      step();
      check(completions == start + 1 && !m_pending, "commit completed once busy fell");
      run_cycles(2);
      check(done, "done_o after the commit");
      check(graph[0] == graph[1], "both copies equal after the commit");
      q_read(A_STATUS, {27'd0, m_copy, 2'b00, 1'b1, 1'b0});
      // done is write-one-to-clear
      q_write(A_STATUS, 32'hFFFF_FFFD);
      q_read(A_STATUS, {27'd0, m_copy, 2'b00, 1'b1, 1'b0});
      q_write(A_STATUS, 32'h2);
      q_read(A_STATUS, {27'd0, m_copy, 4'b0000});
      wait_ops();
      check(!done, "done_o cleared");
      // busy on the new copy never holds a commit
      active_busy_percent = 100;
      q_write(A_CTRL, 32'h1);
      wait_ops();
      run_cycles(3);
      check(!m_pending && done, "commit with only the new copy busy");
      active_busy_percent = 0;
      q_write(A_STATUS, 32'h2);
      wait_ops();
    end
  endtask

  // a clear of done in the cycle in which a commit completes leaves it set
  task automatic test_done_w1c();
    q_write(A_CTRL, 32'h1);
    wait_ops();
    run_cycles(3);
    hold_forever[0] = 1'b1;
    q_write(A_CTRL, 32'h1);
    wait_ops();
    check(m_pending && done, "test setup: done set and a commit pending");
    release_on_write = 1'b1;
    q_write(A_STATUS, 32'h2);
    wait_ops();
    check(!release_on_write, "test setup: busy released with the clear");
    run_cycles(2);
    check(!m_pending && done, "done after a clear that met the completion");
    q_read(A_STATUS, {27'd0, m_copy, 4'b0010});
    q_write(A_STATUS, 32'h2);
    q_read(A_STATUS, {27'd0, m_copy, 4'b0000});
    wait_ops();
  endtask

  // reset during a pending commit, and accesses in the first cycle after it
  task automatic test_reset_mid();
    for (int round = 0; round < 60; round++) q_random_write();
    hold_forever[1] = 1'b1;
    q_write(A_CTRL, 32'h1);
    wait_ops();
    run_cycles(5);
    check(m_pending && copy, "test setup: commit pending on copy 1");
    q_write(tpid_addr(3), 32'h1_1234, SLVERR);
    step();
    rst_n           = 1'b0;
    in_reset_checks = 1'b1;
    op_busy         = 1'b0;
    ops.delete();
    hold_forever[1] = 1'b0;
    model_reset();
    run_cycles(3);
    // offered during reset and in the first cycle after it
    q_read(A_STATUS, 32'h0);
    q_write(tpid_addr(2), 32'h1_9100);
    q_read(tpid_addr(2), 32'h1_9100);
    release_reset = 1'b1;
    step();
    in_reset_checks = 1'b0;
    wait_ops();
    check(graph[0] == graph_of(reset_image()), "copy 0 after reset");
    q_read_all(image[read_copy()]);
    q_write(A_CTRL, 32'h1);
    wait_ops();
    run_cycles(3);
    q_read(A_STATUS, 32'h0000_0012);
    wait_ops();
  endtask

  // commit flip against bvalid, with the response held back
  task automatic test_flip_cycle();
    for (int round = 0; round < 40; round++) begin
      ready_percent = (round % 2 == 0) ? 20 : 100;
      hold_old[0]   = $urandom_range(8);
      hold_old[1]   = $urandom_range(8);
      q_write(A_CTRL, 32'h1);
      ops[$].model_resp = 1'b1;
      q_write(A_STATUS, 32'h2);
      if (round % 3 == 0) begin
        q_random_write();
        ops[$].model_resp = 1'b1;
      end
      wait_ops();
      run_cycles($urandom_range(12));
    end
    ready_percent = 80;
    check(flips == commits, "one flip per commit");
  endtask

  // random writes, commits, clears and busy times
  task automatic test_random();
    for (int round = 0; round < 3000; round++) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 60) q_random_write();
      else if (roll < 70) begin
        hold_old[0] = $urandom_range(20);
        hold_old[1] = $urandom_range(20);
        q_write(A_CTRL, $urandom | 32'h1);
      end else if (roll < 80) q_write(A_STATUS, $urandom);
      else if (roll < 85) q_write(12'($urandom_range(12'hFFF, 12'h280)), $urandom);
      else if (roll < 95) q_peek(12'($urandom_range(12'hC00, 12'h280)));
      else q_peek(A_STATUS);
      ops[$].model_resp = 1'b1;
      if ($urandom_range(3) == 0) wait_ops();
    end
    check(commits > 100 && refusals > 100, "random run reached commits and refusals");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "reset_values";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_parse_graph: test %s", test);
    checks              = 0;
    errors              = 0;
    cycle               = 0;
    op_busy             = 1'b0;
    ready_percent       = 80;
    active_busy_percent = 0;
    release_reset       = 1'b0;
    in_reset_checks     = 1'b1;
    commit_in_flight    = 1'b0;
    release_on_write    = 1'b0;
    copy_prev           = 1'b0;
    bvalid_prev         = 1'b0;
    flips               = 0;
    commits             = 0;
    completions         = 0;
    refusals            = 0;
    foreach (hold_old[port]) begin
      hold_old[port]     = 0;
      hold_forever[port] = 1'b0;
    end
    model_reset();

    // a read offered during reset waits for it to end
    q_read(A_STATUS, 32'h0);
    repeat (4) @(negedge clk);
    release_reset = 1'b1;
    step();
    in_reset_checks = 1'b0;

    case (test)
      "reset_values": test_reset_values();
      "write_read":   test_write_read();
      "fold_order":   test_fold_order();
      "commit_busy":  test_commit_busy();
      "done_w1c":     test_done_w1c();
      "reset_mid":    test_reset_mid();
      "flip_cycle":   test_flip_cycle();
      "random":       test_random();
      default:        fail($sformatf("unknown test %s", test));
    endcase
    wait_ops();
    run_cycles(10);
    report_verdict(checks, errors);
  end

endmodule
