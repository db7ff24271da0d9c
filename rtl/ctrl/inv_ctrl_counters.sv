// =============================================================================
// inv_ctrl_counters.sv : per-port 32-bit event counters
// =============================================================================

`include "inv_assert.svh"

module inv_ctrl_counters
  import inv_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS = NUM_PORTS,
    localparam int unsigned NUM_CNTS   = 16,
    localparam int unsigned BLOCK_W    = clog2_min1(NUM_BLOCKS),
    localparam int unsigned INDEX_W    = $clog2(NUM_CNTS)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  inv_port_cnt_t [NUM_PORTS-1:0] cnt_i,
    input  logic          [  BLOCK_W-1:0] rd_block_i,
    input  logic          [  INDEX_W-1:0] rd_index_i,
    output logic          [         31:0] rd_data_o
);

  // counter numbers, in register order
  localparam int unsigned C_FRAMES_IN = 0;
  localparam int unsigned C_BYTES_IN = 1;
  localparam int unsigned C_HITS = 2;
  localparam int unsigned C_MISSES = 3;
  localparam int unsigned C_DROP_RUNT = 4;
  localparam int unsigned C_DROP_MAC_ERR = 5;
  localparam int unsigned C_DROP_OVERSIZE = 6;
  localparam int unsigned C_DROP_NOT_READY = 7;
  localparam int unsigned C_DROP_LATE = 8;
  localparam int unsigned C_DROP_OUT_FULL = 9;
  localparam int unsigned C_DROP_ACTION = 10;
  localparam int unsigned C_DROP_TTL = 11;
  localparam int unsigned C_DROP_MISS = 12;
  localparam int unsigned C_EXC_SENT = 13;
  localparam int unsigned C_EXC_REFUSED = 14;
  localparam int unsigned C_EDIT_HOST = 15;

  logic [NUM_BLOCKS-1:0][NUM_CNTS-1:0][31:0] count_q;

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    inv_port_cnt_t                      event_q;
    logic          [NUM_CNTS-1:0][31:0] increment;

    // register the pulses first, the adders start from flops
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_q <= '0;
      end else begin
        event_q <= cnt_i[block];
      end
    end

    always_comb begin
      increment                   = '0;
      increment[C_FRAMES_IN]      = 32'(event_q.frame_in);
      increment[C_BYTES_IN]       = event_q.frame_in ? 32'(event_q.bytes_in) : '0;
      increment[C_HITS]           = 32'(event_q.hit);
      increment[C_MISSES]         = 32'(event_q.miss);
      increment[C_DROP_RUNT]      = 32'(event_q.drop_runt);
      increment[C_DROP_MAC_ERR]   = 32'(event_q.drop_mac_err);
      increment[C_DROP_OVERSIZE]  = 32'(event_q.drop_oversize);
      increment[C_DROP_NOT_READY] = 32'(event_q.drop_not_ready);
      increment[C_DROP_LATE]      = 32'(event_q.drop_late);
      increment[C_DROP_OUT_FULL]  = 32'(event_q.drop_output_full);
      increment[C_DROP_ACTION]    = 32'(event_q.drop_action);
      increment[C_DROP_TTL]       = 32'(event_q.drop_ttl);
      increment[C_DROP_MISS]      = 32'(event_q.drop_miss);
      increment[C_EXC_SENT]       = 32'(event_q.exc_sent);
      increment[C_EXC_REFUSED]    = 32'(event_q.exc_refused);
      increment[C_EDIT_HOST]      = 32'(event_q.edit_host);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[block] <= '0;
      end else begin
        for (int unsigned index = 0; index < NUM_CNTS; index++) begin
          count_q[block][index] <= count_q[block][index] + increment[index];
        end
      end
    end
  end

  // offsets past the last counter and blocks that do not exist read 0
  assign rd_data_o = ((32'(rd_block_i) < NUM_BLOCKS) && (32'(rd_index_i) < NUM_CNTS))
                   ? count_q[rd_block_i][rd_index_i] : '0;

  `INV_ASSERT_INIT(counters_blocks, (NUM_BLOCKS >= 1) && (NUM_BLOCKS <= NUM_PORTS))

endmodule
