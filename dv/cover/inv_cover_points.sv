// =============================================================================
// inv_cover_points.sv : cover points and reset snapshot bound into the RTL
// =============================================================================

`include "inv_assert.svh"

// Every module below watches the ports of one RTL module and holds the cover
// points of the test plan for that unit. The points read ports only, so an
// internal rename in the RTL does not touch them.

// =============================================================================
// Key arbiter
// =============================================================================
module inv_cover_key_arb (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [inv_pkg::NUM_PORTS-1:0] key_valid_i
);

  `INV_COVER(keys_both_ports, &key_valid_i)

endmodule

// =============================================================================
// Ingress: IPv4 options push the L4 ports into the second beat
// =============================================================================
module inv_cover_ingress (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         s_axis_tvalid_i,
    input logic [inv_pkg::BEAT_W-1:0]   s_axis_tdata_i,
    input logic                         s_axis_tlast_i
);

  localparam int unsigned BEAT_BYTES = inv_pkg::BEAT_W / 8;
  localparam int unsigned ETH_HDR    = 14;
  localparam int unsigned TAG_BYTES  = 4;
  localparam int unsigned PORT_BYTES = 4;

  typedef logic [BEAT_BYTES-1:0][7:0] beat_bytes_t;

  beat_bytes_t        beat;
  logic               in_frame_q;
  logic        [15:0] type_at   [3];
  logic        [15:0] net_type;
  int unsigned        l3;
  logic        [ 7:0] ver_ihl;
  logic        [ 7:0] proto;
  logic        [12:0] frag;
  logic               ports_late;

  assign beat = beat_bytes_t'(s_axis_tdata_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
    end else if (s_axis_tvalid_i) begin
      in_frame_q <= !s_axis_tlast_i;
    end
  end

  // network header after zero, one or two tags
  always_comb begin
    for (int unsigned tags = 0; tags < 3; tags++) begin
      type_at[tags] = {beat[12+tags*TAG_BYTES], beat[13+tags*TAG_BYTES]};
    end
    l3       = ETH_HDR;
    net_type = type_at[0];
    if (type_at[0] inside {16'h8100, 16'h88A8}) begin
      l3       = ETH_HDR + TAG_BYTES;
      net_type = type_at[1];
      if (type_at[1] inside {16'h8100, 16'h88A8}) begin
        l3       = ETH_HDR + 2 * TAG_BYTES;
        net_type = type_at[2];
      end
    end
    ver_ihl    = beat[l3];
    proto      = beat[l3+9];
    frag       = {beat[l3+6][4:0], beat[l3+7]};
    ports_late = (net_type == 16'h0800) && (ver_ihl[7:4] == 4'd4) && (ver_ihl[3:0] > 4'd5)
              && (frag == '0) && (proto inside {8'd6, 8'd17})
              && (l3 + 4 * int'(ver_ihl[3:0]) + PORT_BYTES > BEAT_BYTES);
  end

  `INV_COVER(l4_ports_in_second_beat, s_axis_tvalid_i && !in_frame_q && !s_axis_tlast_i
                                      && ports_late)

endmodule

// =============================================================================
// Parser: keys of the programmable parse and graph copies in use
// =============================================================================
module inv_cover_parser (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   key_valid_o,
    input inv_pkg::inv_key_req_t                  key_o,
    input logic [inv_parse_pkg::GRAPH_COPIES-1:0] busy_o
);

  localparam int unsigned INFO_W = $bits(inv_parse_pkg::inv_parse_info_t);

  inv_pkg::inv_key_flags_t        flags;
  inv_parse_pkg::inv_parse_info_t info;

  assign flags = key_o.key.flags;
  assign info  = inv_parse_pkg::inv_parse_info_t'(key_o.meta[INFO_W-1:0]);

  `INV_COVER(ipv6_key, key_valid_o && (info.ip_kind == inv_parse_pkg::IP_V6))
  `INV_COVER(ipv6_udp_key, key_valid_o && (info.ip_kind == inv_parse_pkg::IP_V6)
                           && (info.l4_kind == inv_parse_pkg::L4_UDP))
  `INV_COVER(tunnel_inner_ipv6, key_valid_o && flags.tunnel
                                && (info.ip_kind == inv_parse_pkg::IP_V6))
  `INV_COVER(tunnel_outer_tags, key_valid_o && flags.tunnel && (info.outer_tags == 2'd2))
  `INV_COVER(parse_incomplete, key_valid_o && flags.parse_incomplete)
  `INV_COVER(parse_malformed, key_valid_o && flags.header_malformed)
  `INV_COVER(both_copies_busy, &busy_o)
  `INV_COVER(ipv6_fragment_key, key_valid_o && (info.ip_kind == inv_parse_pkg::IP_V6)
                                && flags.ip_fragment)
  `INV_COVER(icmpv6_key, key_valid_o && (info.ip_kind == inv_parse_pkg::IP_V6)
                         && (key_o.key.ip_proto == 8'd58))
  `INV_COVER(user_flags_key, key_valid_o && (flags.user != '0))

endmodule

// =============================================================================
// Editor dispatch
// =============================================================================
module inv_cover_edit_disp (
    input logic                   clk_i,
    input logic                   rst_ni,
    input inv_pkg::inv_port_cnt_t cnt_o
);

  `INV_COVER(ttl_expired, cnt_o.drop_ttl)

endmodule

// =============================================================================
// Cuckoo engine
// =============================================================================
module inv_cover_cuckoo #(
    parameter int unsigned NUM_BANKS = 2
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input logic                                                       cmd_valid_i,
    input inv_pkg::inv_cmd_t                                          cmd_i,
    input logic                                                       cmd_done_o,
    input inv_pkg::inv_status_e                                       cmd_status_o,
    input logic                  [NUM_BANKS-1:0]                      acc_write_a_o,
    input logic                  [NUM_BANKS-1:0]                      acc_write_b_o,
    input logic                  [NUM_BANKS-1:0][inv_pkg::STASH_ENTRIES-1:0] stash_valid_i
);

  import inv_pkg::*;

  // bucket row writes of the command in progress: one for a plain insert,
  // one more for every relocation
  logic [3:0] writes_q;
  logic       insert_done;
  logic       stash_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else if (!cmd_valid_i || cmd_done_o) begin
      writes_q <= '0;
    end else if ((|acc_write_a_o || |acc_write_b_o) && (writes_q != '1)) begin
      writes_q <= writes_q + 1'b1;
    end
  end

  always_comb begin
    stash_full = 1'b0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      stash_full |= &stash_valid_i[bank];
    end
  end

  assign insert_done = cmd_valid_i && cmd_done_o && (cmd_i.opcode == CMD_EXACT_INSERT);

  `INV_COVER(insert_relocated, insert_done && (cmd_status_o == ST_OK) && (writes_q >= 4'd2))
  `INV_COVER(insert_full_stash, insert_done && (cmd_status_o == ST_FULL) && stash_full)

endmodule

// =============================================================================
// Drain before a delete completes
// =============================================================================
module inv_cover_drain (
    input logic clk_i,
    input logic rst_ni,
    input logic busy_o
);

  `INV_COVER(drain_wait, busy_o)

endmodule

// =============================================================================
// Statistics: one rule counted on consecutive cycles
// =============================================================================
module inv_cover_stats #(
    parameter int unsigned NUM_SRCS = 2
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic              [NUM_SRCS-1:0]        fop_valid_i,
    input inv_pkg::inv_fop_t [NUM_SRCS-1:0]        fop_i
);

  import inv_pkg::*;

  logic [NUM_SRCS-1:0]                counted;
  logic [NUM_SRCS-1:0]                counted_q;
  logic [NUM_SRCS-1:0][RULE_ID_W-1:0] rule_q;
  logic                               repeat_hit;

  always_comb begin
    repeat_hit = 1'b0;
    for (int unsigned src = 0; src < NUM_SRCS; src++) begin
      counted[src] = fop_valid_i[src] && (fop_i[src].kind == FOP_HIT);
      for (int unsigned last = 0; last < NUM_SRCS; last++) begin
        repeat_hit |= counted[src] && counted_q[last] && (fop_i[src].rule_id == rule_q[last]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
      rule_q    <= '0;
    end else begin
      counted_q <= counted;
      for (int unsigned src = 0; src < NUM_SRCS; src++) begin
        rule_q[src] <= fop_i[src].rule_id;
      end
    end
  end

  `INV_COVER(hit_back_to_back, repeat_hit)

endmodule

// =============================================================================
// Exception merge
// =============================================================================
module inv_cover_excp (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [inv_pkg::NUM_PORTS-1:0] refused_o
);

  `INV_COVER(token_refused, |refused_o)

endmodule

// =============================================================================
// Command sequencer
// =============================================================================
module inv_cover_ctrl_seq (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic cmd_full_o
);

  `INV_COVER(cmd_fifo_full, cmd_full_o)

endmodule

// =============================================================================
// Parse graph: commits, refusals and the done flag
// =============================================================================
module inv_cover_parse_graph (
    input logic                                                                  clk_i,
    input logic                                                                  rst_ni,
    input logic                                                                  reg_wr_valid_i,
    input logic [inv_reg_pkg::ADDR_W-1:0]                                        reg_wr_addr_i,
    input logic [31:0]                                                           reg_wr_data_i,
    input logic                                                                  reg_wr_error_o,
    input logic                                                                  done_o,
    input logic [inv_pkg::NUM_PORTS-1:0][inv_parse_pkg::GRAPH_COPIES-1:0]        busy_i,
    input logic                                                                  copy_o
);

  logic commit_write;
  logic clear_write;
  logic table_write;
  logic old_busy_port0;
  logic old_busy_port1;

  assign commit_write = reg_wr_valid_i && (reg_wr_addr_i[11:2] == 10'h0A0) && reg_wr_data_i[0];
  assign clear_write = reg_wr_valid_i && (reg_wr_addr_i[11:2] == 10'h0A1) && reg_wr_data_i[1];
  assign table_write = reg_wr_valid_i && ((reg_wr_addr_i[11:4] == 8'h29)
                                          || (reg_wr_addr_i[11:8] == 4'h4)
                                          || (reg_wr_addr_i[11:10] == 2'b10));
  assign old_busy_port0 = busy_i[0][!copy_o];
  assign old_busy_port1 = busy_i[1][!copy_o];

  `INV_COVER(graph_commit, commit_write && !reg_wr_error_o)
  `INV_COVER(graph_second_commit_refused, commit_write && reg_wr_error_o)
  `INV_COVER(graph_table_write_refused, table_write && reg_wr_error_o)
  // the frame bound in the last cycle of the old graph holds the commit
  `INV_COVER(graph_flip_port0_busy, $changed(copy_o) && old_busy_port0)
  `INV_COVER(graph_flip_port1_busy, $changed(copy_o) && old_busy_port1)
  `INV_COVER(graph_flip_idle, $changed(copy_o) && !old_busy_port0 && !old_busy_port1)
  `INV_COVER(graph_done_cleared, $fell(done_o))
  // a clear that meets a completion leaves done set
  `INV_COVER(graph_clear_meets_done, $past(clear_write && done_o) && done_o)

endmodule

// =============================================================================
// Reset snapshot
// =============================================================================
// The counts are written to a second file on the falling clock edge after
// the first rising edge at which the unit is in reset, when every control
// register holds its reset value. scripts/coverage.py subtracts them to tell
// a line reached after reset from one that only the random start state
// reached. Only the first instance to get there writes the file.
package inv_cover_reset_pkg;

  bit taken = 1'b0;

  function automatic void snapshot();
    string name;
    if (!taken) begin
      taken = 1'b1;
      if (!$value$plusargs("coverage_reset_file=%s", name)) name = "coverage_reset.dat";
      $c("Verilated::threadContextp()->coveragep()->write(", name, ");");
    end
  endfunction

endpackage

module inv_cover_reset (
    input logic clk_i,
    input logic rst_ni
);

  initial begin
    @(posedge clk_i iff !rst_ni);
    @(negedge clk_i);
    inv_cover_reset_pkg::snapshot();
  end

  final begin
    if (!inv_cover_reset_pkg::taken) begin
      $error("%m: no coverage reset snapshot, the unit was not in reset at a clock edge");
    end
  end

endmodule

// =============================================================================
// Binds
// =============================================================================
bind inv_key_arb inv_cover_key_arb cover_points (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .key_valid_i(key_valid_i)
);

bind inv_ingress inv_cover_ingress cover_points (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tlast_i (s_axis_tlast_i)
);

bind inv_parser inv_cover_parser cover_points (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .key_valid_o(key_valid_o),
    .key_o      (key_o),
    .busy_o     (busy_o)
);

bind inv_edit_disp inv_cover_edit_disp cover_points (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .cnt_o (cnt_o)
);

bind inv_cuckoo inv_cover_cuckoo #(
    .NUM_BANKS(NUM_BANKS)
) cover_points (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cmd_valid_i  (cmd_valid_i),
    .cmd_i        (cmd_i),
    .cmd_done_o   (cmd_done_o),
    .cmd_status_o (cmd_status_o),
    .acc_write_a_o(acc_write_a_o),
    .acc_write_b_o(acc_write_b_o),
    .stash_valid_i(stash_valid_i)
);

bind inv_drain inv_cover_drain cover_points (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(busy_o)
);

bind inv_stats inv_cover_stats #(
    .NUM_SRCS(NUM_SRCS)
) cover_points (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fop_valid_i(fop_valid_i),
    .fop_i      (fop_i)
);

bind inv_excp inv_cover_excp cover_points (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .refused_o(refused_o)
);

bind inv_ctrl_seq inv_cover_ctrl_seq cover_points (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .push_i    (push_i),
    .cmd_full_o(cmd_full_o)
);

// the unit under test of every testbench
bind inv_parse_graph inv_cover_parse_graph cover_points (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reg_wr_valid_i(reg_wr_valid_i),
    .reg_wr_addr_i (reg_wr_addr_i),
    .reg_wr_data_i (reg_wr_data_i),
    .reg_wr_error_o(reg_wr_error_o),
    .done_o        (done_o),
    .busy_i        (busy_i),
    .copy_o        (copy_o)
);

bind inv_fce_nic    inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_fce_lookup inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_lookup     inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_exact_path inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_tcam_path  inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_ctrl       inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_age        inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_stats      inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_edit       inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_excp       inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_ingress    inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_key_arb    inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_parse_step inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_parse_graph inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_fifo       inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_ram_sp     inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);

bind inv_ram_1r1w   inv_cover_reset cover_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
