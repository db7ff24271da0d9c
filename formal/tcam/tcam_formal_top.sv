// =============================================================================
// tcam_formal_top.sv : reduced ternary path with a free environment
// =============================================================================

// Keys, commands and side-effect completions are free inputs. The
// environment only keeps the command interface rules: a command is held
// until its completion, a side effect completes only while requested, and a
// slot is granted only in a keyless cycle.
module tcam_formal_top
  import inv_pkg::*;
#(
    parameter int unsigned ENTRIES     = 4,
    parameter int unsigned SLICE_BITS  = 4,
    parameter int unsigned KEY_BITS    = 8,
    parameter int unsigned RULE_IDS    = 16,
    parameter int unsigned PRIO_BITS   = 2,
    parameter int unsigned TREE_STAGES = 1,
    parameter bit          WRITES_ONLY = 1'b0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    key_valid_i,
    input logic     [KEY_BITS-1:0] key_i,
    input logic                    cmd_start_i,
    input inv_cmd_t                cmd_i,
    input logic                    rule_op_done_i
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always @(*) begin
    assume (rst_ni == !first_q);
  end

  // Narrow priorities keep the proof small and still give ties and order.
  always @(*) begin
    assume ((cmd_i.prio >> PRIO_BITS) == '0);
  end

  // The write task offers only well-formed column rewrites, with or without
  // a retire slot, which shortens the search to the update under test.
  always @(*) begin
    if (WRITES_ONLY) begin
      assume (cmd_i.opcode == CMD_TCAM_WRITE);
      assume (32'(cmd_i.slot) < ENTRIES);
      assume (32'(cmd_i.rule_id) < RULE_IDS);
      assume (!cmd_i.retire_en || (32'(cmd_i.retire_slot) < ENTRIES));
    end
  end

  // ---------------------------------------------------------------------------
  // Held command
  // ---------------------------------------------------------------------------
  logic     cmd_valid_q;
  inv_cmd_t cmd_q;
  logic     cmd_done;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_done) begin
      cmd_valid_q <= 1'b0;
    end else if (!cmd_valid_q && cmd_start_i) begin
      cmd_valid_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (!cmd_valid_q) begin
      cmd_q <= cmd_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Search and engine, wired as in the lookup path
  // ---------------------------------------------------------------------------
  localparam int unsigned IDX_W = clog2_min1(ENTRIES);
  localparam int unsigned LATENCY = LOOKUP_STAGE + 2 + TREE_STAGES + 1;

  inv_tcam_hit_t                 hit;
  logic                          slot_req;
  logic                          slot_gnt;
  logic                          rule_op_valid;
  inv_status_e                   cmd_status;
  logic          [         63:0] cmd_data;
  logic                          slot_act;
  logic          [RULE_ID_W-1:0] slot_rule;
  logic                          slot_drain;
  inv_rule_op_t                  rule_op;
  logic                          op_valid;
  inv_opcode_e                   op_code;
  logic          [    IDX_W-1:0] op_slot;
  logic                          op_retire_en;
  logic          [    IDX_W-1:0] op_retire_slot;
  logic          [   PRIO_W-1:0] op_prio;
  logic          [RULE_ID_W-1:0] op_rule;
  logic                          op_busy;
  logic                          slot_valid;
  logic          [RULE_ID_W-1:0] slot_rule_id;
  logic                          retire_valid;
  logic          [RULE_ID_W-1:0] retire_rule_id;
  logic                          walk_start;
  logic          [ KEY_BITS-1:0] walk_value;
  logic          [ KEY_BITS-1:0] walk_mask;
  logic                          walk_busy;

  assign slot_gnt = slot_req && !key_valid_i;

  inv_tcam #(
      .ENTRIES    (ENTRIES),
      .SLICE_BITS (SLICE_BITS),
      .KEY_BITS   (KEY_BITS),
      .TREE_STAGES(TREE_STAGES)
  ) u_tcam (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .key_valid_i     (key_valid_i),
      .key_i           (key_i),
      .hit_o           (hit),
      .op_valid_i      (op_valid),
      .op_code_i       (op_code),
      .op_slot_i       (op_slot),
      .op_retire_en_i  (op_retire_en),
      .op_retire_slot_i(op_retire_slot),
      .op_prio_i       (op_prio),
      .op_rule_i       (op_rule),
      .op_busy_o       (op_busy),
      .slot_valid_o    (slot_valid),
      .slot_rule_o     (slot_rule_id),
      .retire_valid_o  (retire_valid),
      .retire_rule_o   (retire_rule_id),
      .walk_start_i    (walk_start),
      .walk_value_i    (walk_value),
      .walk_mask_i     (walk_mask),
      .walk_busy_o     (walk_busy)
  );

  inv_tcam_upd #(
      .ENTRIES (ENTRIES),
      .RULE_IDS(RULE_IDS),
      .KEY_BITS(KEY_BITS)
  ) u_upd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_q),
      .cmd_i           (cmd_q),
      .cmd_done_o      (cmd_done),
      .cmd_status_o    (cmd_status),
      .cmd_data_o      (cmd_data),
      .slot_req_o      (slot_req),
      .slot_gnt_i      (slot_gnt),
      .slot_act_o      (slot_act),
      .slot_rule_o     (slot_rule),
      .slot_drain_o    (slot_drain),
      .rule_op_valid_o (rule_op_valid),
      .rule_op_o       (rule_op),
      .rule_op_done_i  (rule_op_done_i && rule_op_valid),
      .op_valid_o      (op_valid),
      .op_code_o       (op_code),
      .op_slot_o       (op_slot),
      .op_retire_en_o  (op_retire_en),
      .op_retire_slot_o(op_retire_slot),
      .op_prio_o       (op_prio),
      .op_rule_o       (op_rule),
      .op_busy_i       (op_busy),
      .slot_valid_i    (slot_valid),
      .slot_rule_i     (slot_rule_id),
      .retire_valid_i  (retire_valid),
      .retire_rule_i   (retire_rule_id),
      .walk_start_o    (walk_start),
      .walk_value_o    (walk_value),
      .walk_mask_o     (walk_mask),
      .walk_busy_i     (walk_busy)
  );

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  tcam_atomic_check #(
      .ENTRIES (ENTRIES),
      .KEY_BITS(KEY_BITS),
      .LATENCY (LATENCY)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .key_valid_i(key_valid_i),
      .key_i      (key_i),
      .hit_i      (hit),
      .cmd_valid_i(cmd_valid_q),
      .cmd_i      (cmd_q),
      .slot_gnt_i (slot_gnt)
  );

  // Reach: the results of keys entering just before and just after a
  // retiring write commits.
  logic [7:0] since_retire_q;
  logic       key_before_q;
  logic       key_after_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_retire_q <= '0;
      key_before_q   <= 1'b0;
      key_after_q    <= 1'b0;
    end else begin
      if (since_retire_q == '0) begin
        if (slot_gnt && (cmd_q.opcode == CMD_TCAM_WRITE) && cmd_q.retire_en
            && retire_valid) begin
          since_retire_q <= 8'd1;
        end else begin
          key_before_q <= key_valid_i;
        end
      end else if (since_retire_q != '1) begin
        since_retire_q <= since_retire_q + 8'd1;
      end
      if (since_retire_q == 8'd1) begin
        key_after_q <= key_valid_i;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover ((since_retire_q == 8'(LATENCY + 2)) && key_before_q && key_after_q);
    end
  end

endmodule
