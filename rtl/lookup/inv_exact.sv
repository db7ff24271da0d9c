// =============================================================================
// inv_exact.sv : one exact-match bank, cuckoo halves and stash
// =============================================================================

`include "inv_assert.svh"

module inv_exact
  import inv_pkg::*;
#(
    parameter  int unsigned BANK_ENTRIES = BANK_ENTRIES_DEF,
    localparam int unsigned ROWS         = bank_rows(BANK_ENTRIES),
    localparam int unsigned ROW_BITS     = $clog2(ROWS),
    localparam int unsigned STASH_W      = $clog2(STASH_ENTRIES),
    localparam int unsigned CANDIDATES   = 2 * WAYS + STASH_ENTRIES
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    output logic                                 ready_o,
    // stage 1 tokens
    input  logic                                 lookup_i,
    input  logic                                 probe_i,
    input  inv_key_t                             masked_key_i,
    input  logic             [             31:0] seed_i,
    // engine access at the lookup stage
    input  logic                                 acc_read_i,
    input  logic                                 acc_write_a_i,
    input  logic                                 acc_write_b_i,
    input  logic                                 acc_read_next_i,
    input  logic                                 acc_write_a_next_i,
    input  logic                                 acc_write_b_next_i,
    input  logic             [     ROW_BITS-1:0] acc_row_a_i,
    input  logic             [     ROW_BITS-1:0] acc_row_b_i,
    input  inv_bucket_t                          acc_wdata_i,
    input  logic                                 stash_write_i,
    input  logic             [      STASH_W-1:0] stash_idx_i,
    input  inv_exact_entry_t                     stash_wdata_i,
    output logic             [STASH_ENTRIES-1:0] stash_valid_o,
    // probe results
    output logic             [     ROW_BITS-1:0] probe_bucket_a_o,
    output logic             [     ROW_BITS-1:0] probe_bucket_b_o,
    output inv_key_t                             probe_key_o,
    output inv_bucket_t                          row_a_o,
    output inv_bucket_t                          row_b_o,
    output logic             [   CANDIDATES-1:0] match_o,
    output inv_bank_hit_t                        probe_hit_o,
    // lookup result
    output inv_bank_hit_t                        hit_o
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = KEY_W / GROUP_W;
  localparam int unsigned HIT_PADS = EXACT_LAT - 6;

  typedef struct packed {
    logic [RULE_ID_W-1:0] rule_id;
    logic [PRIO_W-1:0]    prio;
  } meta_t;

  typedef logic [GROUPS-1:0] key_diff_t;

  // one bit per 16-bit group of the key, set where the keys differ
  function automatic key_diff_t key_diff(input inv_key_t left, input inv_key_t right);
    logic      [KEY_W-1:0] diff;
    key_diff_t             groups;
    diff = left ^ right;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      groups[group] = |diff[group*GROUP_W+:GROUP_W];
    end
    return groups;
  endfunction

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  logic                sweep_q;
  logic                sweep_next;
  logic [ROW_BITS-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == ROW_BITS'(ROWS - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign sweep_next = sweep_q && (sweep_row_q != ROW_BITS'(ROWS - 1));
  assign ready_o    = !sweep_q;

  // ===========================================================================
  // CRC-32C in two halves, stages 2 and 3
  // ===========================================================================
  logic            lookup_s2_q;
  logic            probe_s2_q;
  logic            lookup_s3_q;
  logic            probe_s3_q;
  logic     [31:0] crc_hi_s2_q;
  logic     [31:0] crc_lo_s2_q;
  logic     [31:0] hash_s3_q;
  inv_key_t        key_s2_q;
  inv_key_t        key_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_s2_q <= 1'b0;
      probe_s2_q  <= 1'b0;
      lookup_s3_q <= 1'b0;
      probe_s3_q  <= 1'b0;
    end else begin
      lookup_s2_q <= lookup_i;
      probe_s2_q  <= probe_i;
      lookup_s3_q <= lookup_s2_q;
      probe_s3_q  <= probe_s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    crc_hi_s2_q <= crc32c_key_upper(seed_i, masked_key_i[KEY_W-1:CRC_LOW_W]);
    crc_lo_s2_q <= crc32c_key_lower(masked_key_i[CRC_LOW_W-1:0]);
    key_s2_q    <= masked_key_i;
    hash_s3_q   <= crc_hi_s2_q ^ crc_lo_s2_q;
    key_s3_q    <= key_s2_q;
  end

  // ===========================================================================
  // Half tables, lookup stage
  // ===========================================================================
  logic                       hash_read;
  // bits above the row index stay zero by the bucket mask
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   ROW_W-1:0] hash_bucket_a;
  logic        [   ROW_W-1:0] hash_bucket_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ROW_BITS-1:0] bucket_a_s3;
  logic        [ROW_BITS-1:0] bucket_b_s3;
  logic                       table_a_req;
  logic                       table_b_req;
  logic                       table_a_we;
  logic                       table_b_we;
  logic        [ROW_BITS-1:0] table_a_addr;
  logic        [ROW_BITS-1:0] table_b_addr;
  inv_bucket_t                table_wdata;
  inv_bucket_t                table_a_rdata;
  inv_bucket_t                table_b_rdata;
  logic        [BUCKET_W-1:0] table_wbits;
  logic        [BUCKET_W-1:0] table_a_rbits;
  logic        [BUCKET_W-1:0] table_b_rbits;

  assign hash_read     = lookup_s3_q || probe_s3_q;
  assign hash_bucket_a = bucket_a(hash_s3_q, ROW_BITS);
  assign hash_bucket_b = bucket_b(hash_s3_q, ROW_BITS);
  assign bucket_a_s3   = hash_bucket_a[ROW_BITS-1:0];
  assign bucket_b_s3   = hash_bucket_b[ROW_BITS-1:0];

  assign table_wdata   = sweep_q ? inv_bucket_t'('0) : acc_wdata_i;

  assign table_wbits   = BUCKET_W'(table_wdata);
  assign table_a_rdata = inv_bucket_t'(table_a_rbits);
  assign table_b_rdata = inv_bucket_t'(table_b_rbits);

  // Requests and write enables are registered from the stage before, so
  // that each drives the enable pins of a whole tile row (35 tiles at the
  // minimum point) straight from a flop.
  logic table_a_req_q;
  logic table_b_req_q;
  logic table_a_we_q;
  logic table_b_we_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_a_req_q <= 1'b1;
      table_b_req_q <= 1'b1;
      table_a_we_q  <= 1'b1;
      table_b_we_q  <= 1'b1;
    end else begin
      table_a_req_q <= sweep_next || lookup_s2_q || probe_s2_q || acc_read_next_i
                    || acc_write_a_next_i;
      table_b_req_q <= sweep_next || lookup_s2_q || probe_s2_q || acc_read_next_i
                    || acc_write_b_next_i;
      table_a_we_q  <= sweep_next || acc_write_a_next_i;
      table_b_we_q  <= sweep_next || acc_write_b_next_i;
    end
  end

  assign table_a_req = table_a_req_q;
  assign table_b_req = table_b_req_q;
  assign table_a_we  = table_a_we_q;
  assign table_b_we  = table_b_we_q;

  // the registered controls match this cycle's accesses
  logic table_control_ok;

  assign table_control_ok =
      (table_a_req_q == (sweep_q || hash_read || acc_read_i || acc_write_a_i))
      && (table_b_req_q == (sweep_q || hash_read || acc_read_i || acc_write_b_i))
      && (table_a_we_q == (sweep_q || acc_write_a_i))
      && (table_b_we_q == (sweep_q || acc_write_b_i));

  always_comb begin
    if (sweep_q) begin
      table_a_addr = sweep_row_q;
      table_b_addr = sweep_row_q;
    end else if (hash_read) begin
      table_a_addr = bucket_a_s3;
      table_b_addr = bucket_b_s3;
    end else begin
      table_a_addr = acc_row_a_i;
      table_b_addr = acc_row_b_i;
    end
  end

  inv_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(BUCKET_W)
  ) u_table_a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (table_a_req),
      .we_i   (table_a_we),
      .addr_i (table_a_addr),
      .wdata_i(table_wbits),
      .rdata_o(table_a_rbits)
  );

  inv_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(BUCKET_W)
  ) u_table_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (table_b_req),
      .we_i   (table_b_we),
      .addr_i (table_b_addr),
      .wdata_i(table_wbits),
      .rdata_o(table_b_rbits)
  );

  assign probe_bucket_a_o = bucket_a_s3;
  assign probe_bucket_b_o = bucket_b_s3;
  assign probe_key_o      = key_s3_q;
  assign row_a_o          = table_a_rdata;
  assign row_b_o          = table_b_rdata;

  // ===========================================================================
  // Stash, written and compared at the lookup stage
  // ===========================================================================
  inv_exact_entry_t [STASH_ENTRIES-1:0] stash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_q <= '0;
    end else if (stash_write_i) begin
      stash_q[stash_idx_i] <= stash_wdata_i;
    end
  end

  for (genvar entry = 0; entry < STASH_ENTRIES; entry++) begin : g_stash_valid
    assign stash_valid_o[entry] = stash_q[entry].valid;
  end

  logic                          lookup_s4_q;
  inv_key_t                      key_s4_q;
  key_diff_t [STASH_ENTRIES-1:0] stash_diff_s4_q;
  logic      [STASH_ENTRIES-1:0] stash_valid_s4_q;
  meta_t     [STASH_ENTRIES-1:0] stash_meta_s4_q;

  always_ff @(posedge clk_i) begin
    key_s4_q <= key_s3_q;
    for (int unsigned entry = 0; entry < STASH_ENTRIES; entry++) begin
      stash_diff_s4_q[entry]  <= key_diff(stash_q[entry].key, key_s3_q);
      stash_valid_s4_q[entry] <= stash_q[entry].valid;
      stash_meta_s4_q[entry]  <= '{rule_id: stash_q[entry].rule_id, prio: stash_q[entry].prio};
    end
  end

  // ===========================================================================
  // Full-key compare, stages 4 and 5
  // ===========================================================================
  logic                                      lookup_s5_q;
  key_diff_t   [              1:0][WAYS-1:0] way_diff_s5_q;
  logic        [              1:0][WAYS-1:0] way_valid_s5_q;
  meta_t       [              1:0][WAYS-1:0] way_meta_s5_q;
  logic        [STASH_ENTRIES-1:0]           stash_match_s5_q;
  meta_t       [STASH_ENTRIES-1:0]           stash_meta_s5_q;
  inv_bucket_t [              1:0]           rows_s4;

  assign rows_s4[0] = table_a_rdata;
  assign rows_s4[1] = table_b_rdata;

  always_ff @(posedge clk_i) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        way_diff_s5_q[half][way] <= key_diff(rows_s4[half][way].key, key_s4_q);
        way_valid_s5_q[half][way] <= rows_s4[half][way].valid;
        way_meta_s5_q[half][way] <= '{
            rule_id: rows_s4[half][way].rule_id,
            prio: rows_s4[half][way].prio
        };
      end
    end
    for (int unsigned entry = 0; entry < STASH_ENTRIES; entry++) begin
      stash_match_s5_q[entry] <= stash_valid_s4_q[entry] && (stash_diff_s4_q[entry] == '0);
    end
    stash_meta_s5_q <= stash_meta_s4_q;
  end

  // ===========================================================================
  // Hit select, stage 6
  // ===========================================================================
  // A key under relocation sits in both halves with the same rule and
  // priority for a while, so the candidates are simply ORed together.
  logic          [CANDIDATES-1:0] candidate_match;
  meta_t         [CANDIDATES-1:0] candidate_meta;
  inv_bank_hit_t                  select;

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        candidate_match[half*WAYS+way] = way_valid_s5_q[half][way]
                                      && (way_diff_s5_q[half][way] == '0);
        candidate_meta[half*WAYS+way] = way_meta_s5_q[half][way];
      end
    end
    for (int unsigned entry = 0; entry < STASH_ENTRIES; entry++) begin
      candidate_match[2*WAYS+entry] = stash_match_s5_q[entry];
      candidate_meta[2*WAYS+entry]  = stash_meta_s5_q[entry];
    end
  end

  always_comb begin
    select = '0;
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      if (candidate_match[cand]) begin
        select.hit     = 1'b1;
        select.rule_id = select.rule_id | candidate_meta[cand].rule_id;
        select.prio    = select.prio | candidate_meta[cand].prio;
      end
    end
  end

  logic                           lookup_s6_q;
  logic          [CANDIDATES-1:0] match_s6_q;
  inv_bank_hit_t                  select_s6_q;

  always_ff @(posedge clk_i) begin
    match_s6_q  <= candidate_match;
    select_s6_q <= select;
  end

  assign match_o     = match_s6_q;
  assign probe_hit_o = select_s6_q;

  // ===========================================================================
  // Hit output, padded to the fixed latency
  // ===========================================================================
  inv_bank_hit_t [HIT_PADS-1:0] hit_pad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_s4_q <= 1'b0;
      lookup_s5_q <= 1'b0;
      lookup_s6_q <= 1'b0;
      hit_pad_q   <= '0;
    end else begin
      lookup_s4_q  <= lookup_s3_q;
      lookup_s5_q  <= lookup_s4_q;
      lookup_s6_q  <= lookup_s5_q;
      hit_pad_q[0] <= lookup_s6_q ? select_s6_q : '0;
      for (int unsigned pad = 1; pad < HIT_PADS; pad++) begin
        hit_pad_q[pad] <= hit_pad_q[pad-1];
      end
    end
  end

  assign hit_o = hit_pad_q[HIT_PADS-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_INIT(exact_rows_pow2, (ROWS >= 2) && (ROWS == (1 << ROW_BITS)) && (ROW_BITS <= ROW_W))
  `INV_ASSERT_INIT(exact_latency_room, (LOOKUP_STAGE == 3) && (EXACT_LAT >= 7))

  `INV_ASSERT_NEVER(
      exact_access_in_sweep,
      sweep_q && (lookup_i || probe_i || acc_read_i || acc_write_a_i || acc_write_b_i || stash_write_i))
  `INV_ASSERT_NEVER(exact_lookup_with_probe, lookup_i && probe_i)
  `INV_ASSERT(exact_one_access, $onehot0({hash_read, acc_read_i, acc_write_a_i, acc_write_b_i,
                                          stash_write_i}))
  `INV_ASSERT(exact_table_control, table_control_ok)

`ifndef SYNTHESIS
  // every candidate of one lookup carries the same rule and priority
  logic select_conflict;

  always_comb begin
    select_conflict = 1'b0;
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      if (candidate_match[cand] && (candidate_meta[cand] != meta_t'({select.rule_id, select.prio}))) begin
        select_conflict = 1'b1;
      end
    end
  end

  `INV_ASSERT_NEVER(exact_one_rule_per_key, lookup_s5_q && select_conflict)
`endif

endmodule
