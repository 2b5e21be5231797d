// Sync, framer and output packer.
// Levels become transitions, four correlators look for the sync ending in every lane,
// and the framing state decides where packets start and end. Its decisions travel as
// boundary records beside a 72-word delay line, long enough to wait out a full sync
// window, and are applied to the delayed bits before the packer cuts them into words.
// At the back, bits are erased until the framing is confirmed and wherever a quality
// verdict fails them or none covers them yet.

`include "sw_assert.svh"

module sw_framer
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the framer fields and switch controls are used
    input  mode_ctrl_t       mode_ctrl_i,
    input  mode_cfg_t        cfg_active_i,
    input  mode_cfg_t        cfg_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  detect_word_t     detect_i,
    input  logic             word_kind_valid_i,
    input  lock_state_e      word_kind_i,
    input  quality_verdict_t verdict_i,
    input  bit_index_t       nco_index_i,
    output switch_req_t      switch_req_o,
    input  logic             switch_ack_i,
    output logic             out_valid_o,
    output out_word_t        out_word_o,
    output sync_event_t      sync_o,
    output logic             frame_locked_o,
    output logic             frame_confirmed_o,
    output logic             sync_found_o,
    output logic             sync_inserted_o,
    output logic             frame_lost_o,
    output logic             slip_o,
    output logic             switch_done_o
);

  localparam int DELAY_W = $bits(delay_word_t);

  logic flush;
  logic accept;
  word_kind_e word_kind;

  // Transition stage
  logic level_q;
  logic level_erase_q;
  trans_word_t trans_q;
  lane_mask_t trans;
  lane_mask_t trans_erase;

  // Working copies
  sync_cfg_t sync_copy;
  sync_cfg_t sync_pending;
  frame_cfg_t frame_copy;
  frame_cfg_t frame_used;
  logic sync_tag_load;
  logic frame_tag_load;

  corr_word_t corr;
  logic record_valid;
  boundary_t record;
  delay_word_t delay_in;
  delay_word_t delay_out;
  logic delay_valid;
  mark_word_t mark;
  lane_mask_t verdict_erase;
  /* verilator lint_off UNUSEDSIGNAL */  // only read by the coverage proof
  lane_mask_t uncovered;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done;

  /* verilator lint_off UNUSEDSIGNAL */  // fill positions and held bits only feed the packer proof
  logic [AXIS_DATA_W-1:0] out_fill;
  logic [7:0] held;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush  = soft_rst_i || mode_ctrl_i.switch_now;
  assign accept = detect_i.valid && !flush;

  // Word kind from the lock state after the word's own step, acquisition when none came
  always_comb begin
    word_kind = WORD_ACQ;
    if (word_kind_valid_i) begin
      unique case (word_kind_i)
        LOCK_TRACK: word_kind = WORD_TRACK;
        LOCK_HOLD: word_kind = WORD_HOLD;
        default: word_kind = WORD_ACQ;
      endcase
    end
  end

  // NRZ to transitions
  always_comb begin
    trans[0] = detect_i.bits[0] ^ level_q;
    trans_erase[0] = detect_i.erase[0] || level_erase_q;
    for (int lane = 1; lane < LANES; lane++) begin
      trans[lane] = detect_i.bits[lane] ^ detect_i.bits[lane-1];
      trans_erase[lane] = detect_i.erase[lane] || detect_i.erase[lane-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b0;
      level_erase_q <= 1'b1;
      trans_q <= '0;
    end else if (flush) begin
      level_q <= 1'b0;
      level_erase_q <= 1'b1;
      trans_q <= '0;
    end else begin
      if (accept) begin
        level_q <= detect_i.bits[LANES-1];
        level_erase_q <= detect_i.erase[LANES-1];
      end
      trans_q.valid <= accept;
      trans_q.index <= detect_i.index;
      trans_q.trans <= trans;
      trans_q.erase <= trans_erase;
      trans_q.tag   <= accept ? detect_i.tag : '0;
      trans_q.kind  <= word_kind;
    end
  end

  // Working copies switch as the tagged word reaches the correlators and the framing state
  assign sync_tag_load  = trans_q.valid && trans_q.tag.active;
  assign frame_tag_load = corr.valid && corr.tag.active;

  sw_framer_copies u_copies (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_active_i (mode_ctrl_i.load_active),
      .switch_now_i  (mode_ctrl_i.switch_now),
      .active_i      (cfg_active_i.framer),
      .pending_i     (cfg_pending_i.framer),
      .sync_tag_i    (sync_tag_load),
      .frame_tag_i   (frame_tag_load),
      .sync_copy_o   (sync_copy),
      .sync_pending_o(sync_pending),
      .frame_copy_o  (frame_copy),
      .frame_used_o  (frame_used)
  );

  sw_framer_corr u_corr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush),
      .copy_i   (sync_copy),
      .pending_i(sync_pending),
      .word_i   (trans_q),
      .word_o   (corr)
  );

  sw_framer_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .word_i           (corr),
      .frame_i          (frame_used),
      .copy_i           (frame_copy),
      .armed_i          (mode_ctrl_i.frame_switch_armed),
      .pending_mode_i   (mode_ctrl_i.pending_mode),
      .nco_index_i      (nco_index_i),
      .switch_ack_i     (switch_ack_i),
      .switch_done_i    (done),
      .switch_req_o     (switch_req_o),
      .record_valid_o   (record_valid),
      .record_o         (record),
      .sync_o           (sync_o),
      .frame_locked_o   (frame_locked_o),
      .frame_confirmed_o(frame_confirmed_o),
      .sync_found_o     (sync_found_o),
      .sync_inserted_o  (sync_inserted_o),
      .frame_lost_o     (frame_lost_o),
      .slip_o           (slip_o)
  );

  // Delay line between decisions and bits
  assign delay_in.index = corr.index;
  assign delay_in.trans = corr.trans;
  assign delay_in.erase = corr.erase;
  assign delay_in.tag   = corr.tag;

  sw_word_delay #(
      .WORDS (DELAY_WORDS),
      .CLOCKS(2),
      .WIDTH (DELAY_W)
  ) u_delay (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (flush),
      .in_valid_i (corr.valid),
      .in_data_i  (delay_in),
      .out_valid_o(delay_valid),
      .out_data_o (delay_out)
  );

  sw_framer_verdict u_verdict (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .verdict_i   (verdict_i),
      .word_valid_i(delay_valid),
      .word_index_i(delay_out.index),
      .erase_o     (verdict_erase),
      .uncovered_o (uncovered)
  );

  sw_framer_mark u_mark (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .record_valid_i (record_valid),
      .record_i       (record),
      .word_valid_i   (delay_valid),
      .word_i         (delay_out),
      .verdict_erase_i(verdict_erase),
      .mark_o         (mark),
      .switch_done_o  (done)
  );

  sw_framer_packer u_packer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .mark_i     (mark),
      .out_valid_o(out_valid_o),
      .out_word_o (out_word_o),
      .out_fill_o (out_fill),
      .held_o     (held)
  );

  assign switch_done_o = done;

  // The tag reaches the frame copy exactly two clocks after the sync copy
  `SW_ASSERT(TagOrder_A, sync_tag_load && !flush |=> ##1 (frame_tag_load || $past(flush)))
  // A kind comes only with a word, and every accepted word reaches the framing state with it
  `SW_ASSERT(KindOnlyWithWord_A, !word_kind_valid_i || detect_i.valid || flush)
  `SW_ASSERT(KindReachesFraming_A,
             accept ##1 !flush ##1 !flush |=> corr.valid && corr.index == $past(detect_i.index, 3)
             && corr.kind == $past(word_kind, 3))
  `SW_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `SW_ASSERT_KNOWN(SyncValidKnown_A, sync_o.valid)
  `SW_ASSERT_KNOWN(PulsesKnown_A, {frame_locked_o, sync_found_o, sync_inserted_o, frame_lost_o,
                                   slip_o, switch_done_o})

endmodule
