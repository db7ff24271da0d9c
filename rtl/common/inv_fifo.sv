// =============================================================================
// inv_fifo.sv : synchronous first-word-fall-through FIFO
// =============================================================================

`include "inv_assert.svh"

// A pushed word is visible at the output one cycle later when the FIFO fits
// in flops (DEPTH x WIDTH <= FLOP_LIMIT) and three cycles later when it sits
// in a 1R1W RAM. count_o counts every word held, the output stage included.
module inv_fifo #(
  parameter int unsigned DEPTH      = 8,
  parameter int unsigned WIDTH      = 32,
  parameter int unsigned FLOP_LIMIT = 4096,
  localparam int unsigned CNT_W     = $clog2(DEPTH + 3) + 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic             full_o,
  input  logic             pop_i,
  output logic             valid_o,
  output logic [WIDTH-1:0] rdata_o,
  output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);
  localparam bit USE_RAM = (DEPTH * WIDTH > FLOP_LIMIT);

  logic push;
  logic pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && valid_o;

  if (!USE_RAM) begin : g_flops

    // ---------------------------------------------------------------------
    // Flop storage
    // ---------------------------------------------------------------------
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;
    logic [CNT_W-1:0] count_q;

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        count_q  <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
        end
        count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
      end
    end

    assign full_o  = (32'(count_q) == DEPTH);
    assign valid_o = (count_q != '0);
    assign rdata_o = mem_q[rd_ptr_q];
    assign count_o = count_q;

  end else begin : g_ram

    // ---------------------------------------------------------------------
    // RAM storage with a two-entry output stage
    // ---------------------------------------------------------------------
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;
    logic [CNT_W-1:0] ram_count_q;
    logic             pending_q;
    logic [WIDTH-1:0] ram_rdata;
    logic [WIDTH-1:0] out_q [2];
    logic             out_head_q;
    logic [1:0]       out_count_q;
    logic             ram_read;

    // read ahead while the output stage has room after this cycle's pop
    assign ram_read = (ram_count_q != '0)
                   && ((32'(out_count_q) + 32'(pending_q) - 32'(pop)) < 2);

    inv_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FLOP_LIMIT (FLOP_LIMIT)
    ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (push),
      .waddr_i (wr_ptr_q),
      .wdata_i (wdata_i),
      .re_i    (ram_read),
      .raddr_i (rd_ptr_q),
      .rdata_o (ram_rdata)
    );

    always_ff @(posedge clk_i) begin
      if (pending_q) begin
        out_q[out_head_q ^ (out_count_q == 2'd1)] <= ram_rdata;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        ram_count_q <= '0;
        pending_q   <= 1'b0;
        out_head_q  <= 1'b0;
        out_count_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_q <= (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
        end
        ram_count_q <= ram_count_q + CNT_W'(push) - CNT_W'(ram_read);
        pending_q   <= ram_read;
        if (pop) begin
          out_head_q <= ~out_head_q;
        end
        out_count_q <= out_count_q + 2'(pending_q) - 2'(pop);
      end
    end

    assign full_o  = (32'(ram_count_q) == DEPTH);
    assign valid_o = (out_count_q != '0);
    assign rdata_o = out_q[out_head_q];
    assign count_o = ram_count_q + CNT_W'(pending_q) + CNT_W'(out_count_q);

  end

  `INV_ASSERT_NEVER(fifo_push_full, push_i && full_o)
  `INV_ASSERT_NEVER(fifo_pop_empty, pop_i && !valid_o)

endmodule
