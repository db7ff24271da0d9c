// =============================================================================
// inv_edit.sv : per-port delay line, disposition, editor and output FIFO
// =============================================================================

`include "inv_assert.svh"

module inv_edit
  import inv_pkg::*;
  import inv_edit_pkg::*;
#(
    parameter logic [SRC_W-1:0] PORT = '0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // only the miss policy of this port is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  inv_cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        beat_valid_i,
    input  inv_beat_t                   beat_i,
    input  logic                        res_valid_i,
    input  inv_result_t                 res_i,
    output logic                        m_axis_tvalid_o,
    output logic          [ BEAT_W-1:0] m_axis_tdata_o,
    output logic          [ KEEP_W-1:0] m_axis_tkeep_o,
    output logic                        m_axis_tlast_o,
    output logic          [QUEUE_W-1:0] m_axis_tdest_o,
    output logic          [TUSER_W-1:0] m_axis_tuser_o,
    input  logic                        m_axis_tready_i,
    output logic                        exc_hdr_valid_o,
    output inv_exc_hdr_t                exc_hdr_o,
    output logic                        exc_beat_valid_o,
    output logic          [ BEAT_W-1:0] exc_beat_data_o,
    output logic          [ KEEP_W-1:0] exc_beat_keep_o,
    output logic                        exc_beat_last_o,
    output logic                        fop_valid_o,
    output inv_fop_t                    fop_o,
    input  logic                        fop_full_i,
    output logic                        shed_o,
    output inv_port_cnt_t               cnt_o
);

  // ===========================================================================
  // Delay line
  // ===========================================================================
  logic       [SEQ_W-1:0] start_seq;
  logic                   end_valid;
  frame_end_t             frame_end;
  logic                   end_pop;
  logic                   due;
  logic                   read_valid;
  line_beat_t             read_beat;

  inv_edit_line u_line (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .start_seq_o (start_seq),
      .end_valid_o (end_valid),
      .end_o       (frame_end),
      .end_pop_i   (end_pop),
      .due_o       (due),
      .read_valid_o(read_valid),
      .read_o      (read_beat)
  );

  // ===========================================================================
  // Disposition
  // ===========================================================================
  logic                           room_plain;
  logic                           room_push;
  logic         [OUT_LEVEL_W-1:0] out_free;
  logic                           frame_valid;
  frame_edit_t                    frame;
  logic                           pass;
  logic                           capture;
  logic                           record_valid;
  record_head_t                   record;
  logic                           record_ready;
  logic         [      LEN_W-1:0] record_length;
  logic                           resolve_valid;
  logic                           resolve_send;
  logic         [      LEN_W-1:0] resolve_length;

  inv_edit_disp u_disp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .miss_to_queue_i (cfg_i.miss_to_queue[PORT]),
      .miss_queue_i    (cfg_i.miss_queue[PORT]),
      .res_valid_i     (res_valid_i),
      .res_i           (res_i),
      .due_i           (due),
      .start_seq_i     (start_seq),
      .end_valid_i     (end_valid),
      .end_i           (frame_end),
      .end_pop_o       (end_pop),
      .room_plain_i    (room_plain),
      .room_push_i     (room_push),
      .out_free_i      (out_free),
      .frame_valid_o   (frame_valid),
      .frame_o         (frame),
      .pass_o          (pass),
      .capture_o       (capture),
      .record_valid_o  (record_valid),
      .record_o        (record),
      .record_ready_o  (record_ready),
      .record_length_o (record_length),
      .resolve_valid_o (resolve_valid),
      .resolve_send_o  (resolve_send),
      .resolve_length_o(resolve_length),
      .fop_valid_o     (fop_valid_o),
      .fop_o           (fop_o),
      .fop_full_i      (fop_full_i),
      .shed_o          (shed_o),
      .cnt_o           (cnt_o)
  );

  // ===========================================================================
  // Exception records
  // ===========================================================================
  inv_edit_excq #(
      .PORT(PORT)
  ) u_excq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .record_valid_i  (record_valid),
      .record_i        (record),
      .record_ready_i  (record_ready),
      .record_length_i (record_length),
      .resolve_valid_i (resolve_valid),
      .resolve_send_i  (resolve_send),
      .resolve_length_i(resolve_length),
      .capture_i       (capture),
      .read_valid_i    (read_valid),
      .read_data_i     (read_beat.data),
      .read_bytes_i    (read_beat.bytes),
      .read_first_i    (read_beat.first),
      .read_last_i     (read_beat.last),
      .exc_hdr_valid_o (exc_hdr_valid_o),
      .exc_hdr_o       (exc_hdr_o),
      .exc_beat_valid_o(exc_beat_valid_o),
      .exc_beat_data_o (exc_beat_data_o),
      .exc_beat_keep_o (exc_beat_keep_o),
      .exc_beat_last_o (exc_beat_last_o)
  );

  // ===========================================================================
  // Editor
  // ===========================================================================
  edit_beat_t  edit_beat;
  logic        shift_valid;
  pipe_beat_t  shift_beat;
  frame_edit_t shift_frame;
  logic        edited_valid;
  pipe_beat_t  edited_beat;
  frame_tag_t  edited_tag;

  assign edit_beat.data  = read_beat.data;
  assign edit_beat.bytes = read_beat.bytes;
  assign edit_beat.last  = read_beat.last;
  assign edit_beat.drop  = read_beat.drop;

  inv_edit_shift u_shift (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_valid_i(frame_valid),
      .frame_i      (frame),
      .beat_valid_i (read_valid && pass),
      .beat_i       (edit_beat),
      .room_plain_o (room_plain),
      .room_push_o  (room_push),
      .out_valid_o  (shift_valid),
      .out_beat_o   (shift_beat),
      .out_frame_o  (shift_frame)
  );

  inv_edit_rewrite u_rewrite (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (shift_valid),
      .in_beat_i  (shift_beat),
      .in_frame_i (shift_frame),
      .out_valid_o(edited_valid),
      .out_beat_o (edited_beat),
      .out_tag_o  (edited_tag)
  );

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  inv_edit_ofifo u_ofifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_valid_i(frame_valid),
      .reserve_beats_i(frame.tag.reserve),
      .free_o         (out_free),
      .in_valid_i     (edited_valid),
      .in_beat_i      (edited_beat),
      .in_tag_i       (edited_tag),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tready_i(m_axis_tready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `INV_ASSERT(tx_frame_tags_constant,
              m_axis_tvalid_o && !m_axis_tlast_o && m_axis_tready_i |=> !m_axis_tvalid_o || ($stable
              (m_axis_tdest_o) && $stable(m_axis_tuser_o)))

endmodule
