// =============================================================================
// inv_edit_ofifo.sv : per-port output FIFO with reservation and rewind
// =============================================================================

`include "inv_assert.svh"

module inv_edit_ofifo
  import inv_pkg::*;
  import inv_edit_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // reservation at admission
    input  logic                         reserve_valid_i,
    input  logic       [    BEATS_W-1:0] reserve_beats_i,
    output logic       [OUT_LEVEL_W-1:0] free_o,
    // edited beats
    input  logic                         in_valid_i,
    input  pipe_beat_t                   in_beat_i,
    input  frame_tag_t                   in_tag_i,
    // tx stream
    output logic                         m_axis_tvalid_o,
    output logic       [     BEAT_W-1:0] m_axis_tdata_o,
    output logic       [     KEEP_W-1:0] m_axis_tkeep_o,
    output logic                         m_axis_tlast_o,
    output logic       [    QUEUE_W-1:0] m_axis_tdest_o,
    output logic       [    TUSER_W-1:0] m_axis_tuser_o,
    input  logic                         m_axis_tready_i
);

  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    logic               last;
    logic [QUEUE_W-1:0] tdest;
    logic [TUSER_W-1:0] tuser;
  } out_word_t;

  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [KEEP_W-1:0]  keep;
    logic               last;
    logic [QUEUE_W-1:0] tdest;
    logic [TUSER_W-1:0] tuser;
  } tx_beat_t;

  // ===========================================================================
  // Write side
  // ===========================================================================
  // A cut-through frame is readable beat by beat. A store-and-forward frame
  // becomes readable at its last beat, or is rewound when that beat carries
  // a drop mark. Beats past its reservation are not written and drop it.
  logic      [OUT_LEVEL_W-1:0] wr_ptr_q;
  logic      [OUT_LEVEL_W-1:0] commit_q;
  logic      [OUT_LEVEL_W-1:0] start_q;
  logic      [    BEATS_W-1:0] written_q;
  logic                        over_q;
  logic      [OUT_LEVEL_W-1:0] frame_start;
  logic      [    BEATS_W-1:0] prior;
  logic                        write;
  logic      [OUT_LEVEL_W-1:0] wr_ptr_next;
  logic      [    BEATS_W-1:0] written;
  logic                        over;
  logic                        rewind;
  logic      [    BEATS_W-1:0] release_beats;
  out_word_t                   wr_word;

  assign frame_start = (in_beat_i.index == 2'd0) ? wr_ptr_q : start_q;
  assign prior = (in_beat_i.index == 2'd0) ? '0 : written_q;
  assign write = in_valid_i && (prior < in_tag_i.reserve);
  assign wr_ptr_next = wr_ptr_q + OUT_LEVEL_W'(write);
  assign written = prior + BEATS_W'(write);
  assign over = (!(in_beat_i.index == 2'd0) && over_q) || !write;
  assign rewind = in_valid_i && in_beat_i.last && in_tag_i.sf && (in_beat_i.drop || over);
  assign release_beats = !(in_valid_i && in_beat_i.last) ? '0
                       : (rewind ? in_tag_i.reserve : in_tag_i.reserve - written);

  assign wr_word.data = in_beat_i.data;
  assign wr_word.bytes = in_beat_i.bytes;
  assign wr_word.last = in_beat_i.last;
  assign wr_word.tdest = in_tag_i.tdest;
  assign wr_word.tuser = in_tag_i.tuser;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      commit_q  <= '0;
      start_q   <= '0;
      written_q <= '0;
      over_q    <= 1'b0;
    end else if (in_valid_i) begin
      start_q   <= frame_start;
      written_q <= written;
      over_q    <= over;
      if (rewind) begin
        wr_ptr_q <= frame_start;
      end else begin
        wr_ptr_q <= wr_ptr_next;
        if (!in_tag_i.sf || in_beat_i.last) begin
          commit_q <= wr_ptr_next;
        end
      end
    end
  end

  // ===========================================================================
  // Reservation
  // ===========================================================================
  // Free beats are neither held nor reserved by an admitted frame. The
  // reservation comes through the disposition late in the cycle, so it is
  // registered first and taken off the count one cycle later. The count
  // meanwhile still holds it, and the port subtracts it on the way out.
  logic [OUT_LEVEL_W-1:0] free_q;
  logic [OUT_LEVEL_W-1:0] reserved_q;
  logic                   pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= OUT_LEVEL_W'(OUT_DEPTH);
      reserved_q <= '0;
    end else begin
      free_q     <= free_q - reserved_q + OUT_LEVEL_W'(release_beats) + OUT_LEVEL_W'(pop);
      reserved_q <= reserve_valid_i ? OUT_LEVEL_W'(reserve_beats_i) : '0;
    end
  end

  assign free_o = free_q - reserved_q;

  // ===========================================================================
  // Read side
  // ===========================================================================
  logic      [OUT_LEVEL_W-1:0] rd_ptr_q;
  logic                        pending_q;
  logic                        ram_read;
  out_word_t                   ram_word;
  tx_beat_t                    out_q       [2];
  logic                        out_head_q;
  logic      [            1:0] out_count_q;
  tx_beat_t                    ram_beat;

  assign pop      = m_axis_tvalid_o && m_axis_tready_i;
  assign ram_read = (rd_ptr_q != commit_q) && ((32'(out_count_q) + 32'(pending_q) - 32'(pop)) < 2);

  inv_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_word_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(wr_ptr_q[OUT_PTR_W-1:0]),
      .wdata_i(wr_word),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q[OUT_PTR_W-1:0]),
      .rdata_o(ram_word)
  );

  assign ram_beat.data  = ram_word.data;
  assign ram_beat.keep  = bytes_keep(ram_word.bytes);
  assign ram_beat.last  = ram_word.last;
  assign ram_beat.tdest = ram_word.tdest;
  assign ram_beat.tuser = ram_word.tuser;

  always_ff @(posedge clk_i) begin
    if (pending_q) begin
      out_q[out_head_q^(out_count_q==2'd1)] <= ram_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q    <= '0;
      pending_q   <= 1'b0;
      out_head_q  <= 1'b0;
      out_count_q <= '0;
    end else begin
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      pending_q <= ram_read;
      if (pop) begin
        out_head_q <= ~out_head_q;
      end
      out_count_q <= out_count_q + 2'(pending_q) - 2'(pop);
    end
  end

  assign m_axis_tvalid_o = (out_count_q != '0);
  assign m_axis_tdata_o  = out_q[out_head_q].data;
  assign m_axis_tkeep_o  = out_q[out_head_q].keep;
  assign m_axis_tlast_o  = out_q[out_head_q].last;
  assign m_axis_tdest_o  = out_q[out_head_q].tdest;
  assign m_axis_tuser_o  = out_q[out_head_q].tuser;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT_NEVER(reserve_overrun, reserve_valid_i && (OUT_LEVEL_W'(reserve_beats_i) > free_o))
  `INV_ASSERT(stored_within_reserve, (wr_ptr_q - rd_ptr_q) <= OUT_LEVEL_W'(OUT_DEPTH) - free_o)
  `INV_ASSERT(free_in_range, free_q <= OUT_LEVEL_W'(OUT_DEPTH) && reserved_q <= free_q)
  `INV_ASSERT(cut_through_fits, in_valid_i && !in_tag_i.sf |-> write)
  `INV_ASSERT_NEVER(overflow_undropped, rewind && !in_beat_i.drop)
  `INV_ASSERT_KNOWN(tvalid_known, m_axis_tvalid_o)
  `INV_ASSERT(tx_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                         (m_axis_tdata_o))

endmodule
