// The defect detector drives the lock state machine as at the top level, and the timing
// loop must leave HOLD and HOLD_EXPIRED a fixed number of words after a defect ends. The
// decision words that reach the timing loop are the bit words delayed by 3 words plus 4
// clocks, the latency of the asymmetry unit and the threshold detector together. Their
// content, the samples, the mode entries, the framer events and the restart requests are
// free.

module hold_exit_prop
  import sw_pkg::*;
  import sw_tl_pkg::*;
  import sw_defect_pkg::*;
(
    input logic           clk_i,
    input bit_word_t      bit_word_i,
    input mode_ctrl_t     mode_ctrl_i,
    input mode_cfg_t      cfg_active_i,
    input mode_cfg_t      cfg_pending_i,
    input decision_word_t decision_i,
    input sync_event_t    sync_i,
    input logic           frame_lost_i,
    input logic           restart_i,
    // Free marks, so committed verdicts may meet the hold at any word
    input logic           mark_valid_i,
    input bit_index_t     mark_index_i,
    input logic           defect_mark_i
);

  localparam int CLEAN_W = 5;
  localparam int GUARD_LIMIT = 64;
  localparam logic [CLEAN_W-1:0] CLEAN_MAX = '1;

  // Reset in the first clock only
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q;

  // Small post-guards keep the word count short
  always_comb begin
    assume (cfg_active_i.defect.post_guard < 12'(GUARD_LIMIT));
    assume (cfg_pending_i.defect.post_guard < 12'(GUARD_LIMIT));
  end

  // Units as wired at the top
  logic soft_rst;
  defect_state_t defect;
  detect_word_t framer_in;
  logic framer_mark;
  logic decision_valid;
  logic decision_data;
  decision_word_t decision;
  nco_ctrl_t nco_ctrl;
  lock_state_e lock_state;
  logic signed [FREQ_W-1:0] loop_freq;
  logic lock_acquired;
  logic lock_lost;
  logic hold_expired;
  logic acq_restart;
  phase_err_t phase_err;

  assign soft_rst = mode_ctrl_i.dp_reset;

  sw_defect u_defect (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .bit_word_i   (bit_word_i),
      .detect_i     ('0),
      .defect_o     (defect),
      .detect_o     (framer_in),
      .defect_mark_o(framer_mark)
  );

  sw_word_delay #(
      .WORDS (3),
      .CLOCKS(4),
      .WIDTH (1)
  ) u_decision_path (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .soft_rst_i (soft_rst),
      .in_valid_i (bit_word_i.valid),
      .in_data_i  (1'b0),
      .out_valid_o(decision_valid),
      .out_data_o (decision_data)
  );

  always_comb begin
    decision = decision_i;
    decision.valid = decision_valid;
  end

  sw_timing_loop u_timing_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .soft_rst_i     (soft_rst),
      .mode_ctrl_i    (mode_ctrl_i),
      .cfg_active_i   (cfg_active_i),
      .cfg_pending_i  (cfg_pending_i),
      .decision_i     (decision),
      .sync_i         (sync_i),
      .frame_lost_i   (frame_lost_i),
      .restart_i      (restart_i),
      .hold_req_i     (defect.freeze),
      .mark_valid_i   (mark_valid_i),
      .mark_index_i   (mark_index_i),
      .defect_mark_i  (defect_mark_i),
      .nco_ctrl_o     (nco_ctrl),
      .lock_state_o   (lock_state),
      .freq_o         (loop_freq),
      .lock_acquired_o(lock_acquired),
      .lock_lost_o    (lock_lost),
      .hold_expired_o (hold_expired),
      .acq_restart_o  (acq_restart),
      .phase_err_o    (phase_err)
  );

  // Clean condition words since the last defective one, and the post-guard its stop owes
  defect_cond_t cond;
  logic seen_q;
  logic was_defective_q;
  logic [CLEAN_W-1:0] clean_q;
  logic [CLEAN_W-1:0] since_stop_q;
  post_guard_t guard_q;
  logic [CLEAN_W+1:0] guard_spent;
  logic [CLEAN_W+1:0] guard_left;
  logic [CLEAN_W-1:0] clean_next;
  post_guard_t guard_next;
  logic [CLEAN_W-1:0] exit_words;
  logic exit_due;

  assign cond = u_defect.cond;
  assign clean_next = (clean_q == CLEAN_MAX) ? CLEAN_MAX : clean_q + 1'b1;
  assign guard_spent = {since_stop_q, 2'b00};
  assign guard_left = ((CLEAN_W + 2)'(guard_q) > guard_spent) ?
      (CLEAN_W + 2)'(guard_q) - guard_spent : '0;

  // A stop owes its own G or what is left of the previous stop's guard, the larger
  assign guard_next = !was_defective_q ? guard_q :
      (guard_left > (CLEAN_W + 2)'(cond.post_guard)) ? POST_GUARD_W'(guard_left) : cond.post_guard;

  // Freeze falls after the clean word ceil(Rs / 4) + 1, Rs the guard the stop owes
  assign exit_words = CLEAN_W'((13'(guard_next) + 13'd3) >> 2) + 1'b1;
  assign exit_due = cond.valid && !cond.defective && !soft_rst && seen_q && clean_next >= exit_words;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst) begin
      seen_q <= 1'b0;
      was_defective_q <= 1'b0;
      clean_q <= '0;
      since_stop_q <= CLEAN_MAX;
      guard_q <= '0;
    end else if (cond.valid) begin
      if (!cond.defective && was_defective_q) since_stop_q <= CLEAN_W'(1);
      else if (since_stop_q != CLEAN_MAX) since_stop_q <= since_stop_q + 1'b1;
      if (cond.defective) begin
        seen_q  <= 1'b1;
        clean_q <= '0;
      end else begin
        guard_q <= guard_next;
        clean_q <= clean_next;
      end
      was_defective_q <= cond.defective;
    end
  end

  // The decision word that sees freeze low arrives one clock after the condition word,
  // and the state machine leaves HOLD two clocks later. A mode load in that clock drops
  // the word, so the check is skipped then.
  logic [2:0] due_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q[0] <= exit_due;
      due_q[1] <= due_q[0] && !mode_ctrl_i.load_active;
      due_q[2] <= due_q[1];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!due_q[2] || (lock_state != LOCK_HOLD && lock_state != LOCK_HOLD_EXPIRED));
    end
  end

endmodule
