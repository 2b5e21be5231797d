// Framing control with the switch side tied off, on the shared word stream, for the
// harnesses that judge framing alone

  switch_req_t switch_req;
  logic record_valid;
  boundary_t record;
  sync_event_t sync_event;
  logic framed;
  logic confirmed;
  logic found;
  logic inserted;
  logic lost;
  logic slip;

  `include "framer_words.svh"

  sw_framer_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .word_i           (word),
      .frame_i          (frame_i),
      .copy_i           (frame_i),
      .armed_i          (1'b0),
      .pending_mode_i   ('0),
      .nco_index_i      ('0),
      .switch_ack_i     (1'b0),
      .switch_done_i    (1'b0),
      .switch_req_o     (switch_req),
      .record_valid_o   (record_valid),
      .record_o         (record),
      .sync_o           (sync_event),
      .frame_locked_o   (framed),
      .frame_confirmed_o(confirmed),
      .sync_found_o     (found),
      .sync_inserted_o  (inserted),
      .frame_lost_o     (lost),
      .slip_o           (slip)
  );
