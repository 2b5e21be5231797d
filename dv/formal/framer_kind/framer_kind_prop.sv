// Word kinds at the framing state: every accepted word reaches sw_framer_ctrl with the kind
// that came with it, and a word without a kind is an acquisition word

module framer_kind_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic             clk_i,
    input logic             soft_rst_i,
    input mode_ctrl_t       mode_ctrl_i,
    input mode_cfg_t        cfg_active_i,
    input mode_cfg_t        cfg_pending_i,
    input detect_word_t     detect_i,
    input logic             word_kind_valid_i,
    input lock_state_e      word_kind_i,
    input quality_verdict_t verdict_i,
    input bit_index_t       nco_index_i,
    input logic             switch_ack_i
);

  localparam int STAGES = 3;

  // Reset in the first clock only
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q;

  switch_req_t switch_req;
  logic out_valid;
  out_word_t out_word;
  sync_event_t sync_event;
  logic frame_locked;
  logic frame_confirmed;
  logic sync_found;
  logic sync_inserted;
  logic frame_lost;
  logic slip;
  logic switch_done;

  sw_framer u_framer (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst_i),
      .mode_ctrl_i      (mode_ctrl_i),
      .cfg_active_i     (cfg_active_i),
      .cfg_pending_i    (cfg_pending_i),
      .detect_i         (detect_i),
      .word_kind_valid_i(word_kind_valid_i),
      .word_kind_i      (word_kind_i),
      .verdict_i        (verdict_i),
      .nco_index_i      (nco_index_i),
      .switch_req_o     (switch_req),
      .switch_ack_i     (switch_ack_i),
      .out_valid_o      (out_valid),
      .out_word_o       (out_word),
      .sync_o           (sync_event),
      .frame_locked_o   (frame_locked),
      .frame_confirmed_o(frame_confirmed),
      .sync_found_o     (sync_found),
      .sync_inserted_o  (sync_inserted),
      .frame_lost_o     (frame_lost),
      .slip_o           (slip),
      .switch_done_o    (switch_done)
  );

  // Word classes by the lock state after each word's own step
  logic flush;
  word_kind_e expected;

  assign flush = soft_rst_i || mode_ctrl_i.switch_now;

  always_comb begin
    expected = WORD_ACQ;
    if (word_kind_valid_i && word_kind_i == LOCK_TRACK) expected = WORD_TRACK;
    if (word_kind_valid_i && word_kind_i == LOCK_HOLD) expected = WORD_HOLD;
  end

  // Accepted words on their way to the framing state, dropped by a flush as the stages are
  logic [STAGES-1:0] sent_valid_q;
  word_kind_e [STAGES-1:0] sent_kind_q;
  bit_index_t [STAGES-1:0] sent_index_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= '0;
      sent_kind_q  <= '0;
      sent_index_q <= '0;
    end else begin
      sent_valid_q[0] <= detect_i.valid && !flush;
      sent_kind_q[0]  <= expected;
      sent_index_q[0] <= detect_i.index;
      for (int stage = 1; stage < STAGES; stage++) begin
        sent_valid_q[stage] <= sent_valid_q[stage-1] && !flush;
        sent_kind_q[stage]  <= sent_kind_q[stage-1];
        sent_index_q[stage] <= sent_index_q[stage-1];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_framer.corr.valid == sent_valid_q[STAGES-1]);
      assert (!sent_valid_q[STAGES-1] || u_framer.corr.index == sent_index_q[STAGES-1]);
      assert (!sent_valid_q[STAGES-1] || u_framer.corr.kind == sent_kind_q[STAGES-1]);
    end
  end

endmodule
