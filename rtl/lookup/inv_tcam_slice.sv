// =============================================================================
// inv_tcam_slice.sv : one key slice, two half RAMs and walkers
// =============================================================================

`include "inv_assert.svh"

// Row r of half h holds the match vector of slice value {r, h}. A key reads
// only the half its low value bit selects, and the other half is free to the
// column walker of that half in the same cycle.
//
// A walker rewrites its half row by row with a read and a write. When the
// cycle after the read is also free, the row is written back straight from
// the read data. Otherwise the row waits in a buffer shared by both halves
// until the next free cycle. Only one half can need the buffer in a cycle,
// because the next key selects a single half.
module inv_tcam_slice #(
    parameter  int unsigned ENTRIES    = 512,
    parameter  int unsigned SLICE_BITS = 8,
    localparam int unsigned ROW_BITS   = SLICE_BITS - 1,
    localparam int unsigned ROWS       = 1 << ROW_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    // search
    input  logic                  search_valid_i,
    input  logic [SLICE_BITS-1:0] search_value_i,
    input  logic                  next_valid_i,
    input  logic                  next_half_i,
    output logic [   ENTRIES-1:0] match_o,

    // column rewrite
    input  logic                  walk_start_i,
    input  logic [SLICE_BITS-1:0] walk_value_i,
    input  logic [SLICE_BITS-1:0] walk_mask_i,
    input  logic [   ENTRIES-1:0] walk_column_i,
    output logic                  walk_busy_o
);

  localparam int unsigned HALVES = 2;

  typedef enum logic [1:0] {
    BUF_EMPTY = 2'd0,
    BUF_LOAD  = 2'd1,
    BUF_FULL  = 2'd2
  } buf_state_e;

  // ---------------------------------------------------------------------------
  // Walker state
  // ---------------------------------------------------------------------------
  logic       [ HALVES-1:0][ROW_BITS-1:0] row_q;
  logic       [ HALVES-1:0]               left_q;
  logic       [ HALVES-1:0]               direct_q;
  logic       [ HALVES-1:0]               search_q;
  buf_state_e                             buf_state_q;
  logic                                   buf_half_q;
  logic       [ENTRIES-1:0]               buf_q;
  logic                                   sel_half_q;

  logic       [ HALVES-1:0][ ENTRIES-1:0] rdata;
  logic       [ HALVES-1:0]               free_now;
  logic       [ HALVES-1:0]               free_next;
  logic       [ HALVES-1:0]               owns_buf;
  logic       [ HALVES-1:0]               wr_direct;
  logic       [ HALVES-1:0]               wr_buffer;
  logic       [ HALVES-1:0]               may_read;
  logic       [ HALVES-1:0]               rd_direct;
  logic       [ HALVES-1:0]               rd_buffer;
  logic       [ HALVES-1:0]               row_write;
  logic       [ HALVES-1:0]               new_bit;
  logic                                   buf_open;

  // ---------------------------------------------------------------------------
  // Port schedule per half
  // ---------------------------------------------------------------------------
  assign buf_open = (buf_state_q == BUF_EMPTY)
                 || ((buf_state_q == BUF_FULL) && wr_buffer[buf_half_q]);

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    localparam logic HALF = (half == 1);

    logic [ROW_BITS-1:0]   addr;
    logic [ENTRIES-1:0]    old_row;
    logic [ENTRIES-1:0]    wdata;
    logic [SLICE_BITS-1:0] row_value;

    assign free_now[half] = !search_q[half];
    assign free_next[half] = !(next_valid_i && (next_half_i == HALF));
    assign owns_buf[half] = (buf_state_q != BUF_EMPTY) && (buf_half_q == HALF);

    assign wr_direct[half] = direct_q[half];
    assign wr_buffer[half] = (buf_state_q == BUF_FULL) && (buf_half_q == HALF) && free_now[half];
    assign may_read[half] = left_q[half] && !direct_q[half] && !owns_buf[half] && free_now[half];
    assign rd_direct[half] = may_read[half] && free_next[half];
    assign rd_buffer[half] = may_read[half] && !free_next[half] && buf_open;
    assign row_write[half] = wr_direct[half] || wr_buffer[half];

    // column bit of this row for the new entry
    assign row_value = {row_q[half], HALF};
    assign new_bit[half] = (((row_value ^ walk_value_i) & walk_mask_i) == '0);

    assign addr = search_q[half] ? search_value_i[SLICE_BITS-1:1] : row_q[half];
    assign old_row = wr_direct[half] ? rdata[half] : buf_q;
    assign wdata = (old_row & ~walk_column_i) | (walk_column_i & {ENTRIES{new_bit[half]}});

    // The RAM is enabled for the whole walk rather than on each walker
    // access, so the tile enables are one gate from two flops and do not
    // hang off the write enable net. A walker cycle without an access reads
    // row_q, and no key uses that match vector.
    inv_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(ENTRIES)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (search_q[half] || left_q[half]),
        .we_i   (row_write[half]),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata[half])
    );
  end

  // ---------------------------------------------------------------------------
  // Search request
  // ---------------------------------------------------------------------------
  // The half a key reads is registered from next_valid_i and next_half_i a
  // cycle ahead, so the RAM request starts at a flop and the search inputs
  // reach only the address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= '0;
    end else begin
      search_q[0] <= next_valid_i && !next_half_i;
      search_q[1] <= next_valid_i && next_half_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Walkers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q    <= '0;
      left_q   <= '0;
      direct_q <= '0;
    end else if (walk_start_i) begin
      row_q    <= '0;
      left_q   <= '1;
      direct_q <= '0;
    end else begin
      for (int unsigned half = 0; half < HALVES; half++) begin
        direct_q[half] <= rd_direct[half];
        if (row_write[half]) begin
          row_q[half] <= row_q[half] + 1'b1;
          if (row_q[half] == ROW_BITS'(ROWS - 1)) begin
            left_q[half] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared row buffer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_state_q <= BUF_EMPTY;
      buf_half_q  <= 1'b0;
    end else if (walk_start_i) begin
      buf_state_q <= BUF_EMPTY;
    end else if (|rd_buffer) begin
      buf_state_q <= BUF_LOAD;
      buf_half_q  <= rd_buffer[1];
    end else if (buf_state_q == BUF_LOAD) begin
      buf_state_q <= BUF_FULL;
    end else if (|wr_buffer) begin
      buf_state_q <= BUF_EMPTY;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_state_q == BUF_LOAD) begin
      buf_q <= rdata[buf_half_q];
    end
  end

  assign walk_busy_o = |left_q;

  // ---------------------------------------------------------------------------
  // Search output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    sel_half_q <= search_value_i[0];
  end

  assign match_o = sel_half_q ? rdata[1] : rdata[0];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `INV_ASSERT_INIT(slice_bits_range, SLICE_BITS >= 2)
  `INV_ASSERT(
      slice_search_announced,
      search_q == {search_valid_i && search_value_i[0], search_valid_i && !search_value_i[0]})
  `INV_ASSERT_NEVER(slice_direct_on_search, |(wr_direct & search_q))
  `INV_ASSERT_NEVER(slice_two_buffer_reads, &rd_buffer)
  `INV_ASSERT_NEVER(slice_start_while_busy, walk_start_i && walk_busy_o)
  `INV_ASSERT(slice_buffer_owner_busy, (buf_state_q != BUF_EMPTY) |-> left_q[buf_half_q])

endmodule
