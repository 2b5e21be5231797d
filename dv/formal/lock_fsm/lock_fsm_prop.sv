// Lock state machine leaves HOLD within its bound, holds on every request and returns to
// the state it came from. hold_req_i is a free input, so the bound holds for any freeze
// source, the defect detector included. PHASE_ACQ is left after at most PHASE_ACQ_TRIES
// lock windows from its entry or its last stage-2 step and reaches TRACK only after a whole
// window without one, only a loop that was tracking reports a loss of lock, only TRACK words
// enter the loss windows, and acquisition gives a no-progress verdict within the timer of
// its start or of its first accepted stage-2 distance, whatever distances follow.


module lock_fsm_prop
  import sw_pkg::*;
  import sw_tl_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              restart_i,
    input logic              word_i,
    input logic              reacquire_req_i,
    input logic              hold_req_i,
    input logic              quiet_i,
    input logic [CNT3_W-1:0] transitions_i,
    input logic [CNT3_W-1:0] poor_errors_i,
    input logic [  CNT3_W:0] violations_i,
    input logic [CNT3_W-1:0] slow_slips_i,
    input logic [CNT3_W-1:0] fast_slips_i,
    input logic              frame_lost_i,
    input logic              fd2_apply_i,
    input logic              fd2_launch_i,
    input logic              loss_commit_i,
    input logic              timeout_commit_i,
    input logic [       7:0] freq_lock_words_i,
    input logic [       7:0] phase_lock_words_i,
    input logic [       7:0] loss_viol_limit_i,
    input logic [       7:0] loss_window_i,
    input logic [      15:0] hold_limit_i,
    input logic [      15:0] acq_timeout_i
);

  lock_state_e state;
  lock_state_e state_next;
  logic held;
  logic hold_entry;
  logic acquired;
  logic lost;
  logic expired;
  logic reacquire;
  logic flagged;
  logic acq_restart;
  logic loss_counted;
  logic timeout_verdict;
  logic flush;

  sw_tl_lock_fsm u_fsm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .restart_i         (restart_i),
      .word_i            (word_i),
      .reacquire_req_i   (reacquire_req_i),
      .hold_req_i        (hold_req_i),
      .quiet_i           (quiet_i),
      .transitions_i     (transitions_i),
      .poor_errors_i     (poor_errors_i),
      .violations_i      (violations_i),
      .slow_slips_i      (slow_slips_i),
      .fast_slips_i      (fast_slips_i),
      .frame_lost_i      (frame_lost_i),
      .fd2_apply_i       (fd2_apply_i),
      .fd2_launch_i      (fd2_launch_i),
      .loss_commit_i     (loss_commit_i),
      .timeout_commit_i  (timeout_commit_i),
      .freq_lock_words_i (freq_lock_words_i),
      .phase_lock_words_i(phase_lock_words_i),
      .loss_viol_limit_i (loss_viol_limit_i),
      .loss_window_i     (loss_window_i),
      .hold_limit_i      (hold_limit_i),
      .acq_timeout_i     (acq_timeout_i),
      .state_o           (state),
      .state_next_o      (state_next),
      .held_o            (held),
      .hold_entry_o      (hold_entry),
      .lock_acquired_o   (acquired),
      .lock_lost_o       (lost),
      .hold_expired_o    (expired),
      .reacquire_o       (reacquire),
      .lost_o            (flagged),
      .acq_restart_o     (acq_restart),
      .counted_o         (loss_counted),
      .timeout_verdict_o (timeout_verdict),
      .flush_o           (flush)
  );

  // Start in reset, then keep a small constant hold limit, lock window and timer
  logic first_q = 1'b1;
  logic [15:0] limit_q;
  logic [7:0] lock_words_q;
  logic [15:0] timeout_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    limit_q <= hold_limit_i;
    lock_words_q <= phase_lock_words_i;
    timeout_q <= acq_timeout_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (hold_limit_i <= 16'd16);
    assume (phase_lock_words_i <= 8'd15);
    assume (acq_timeout_i <= 16'd40);
    if (!first_q) assume (hold_limit_i == limit_q);
    if (!first_q) assume (phase_lock_words_i == lock_words_q);
    if (!first_q) assume (acq_timeout_i == timeout_q);
  end

  // History
  logic in_hold;
  logic [4:0] hold_words_q;
  lock_state_e entered_from_q;
  lock_state_e previous_q;
  logic exit_due_q;
  logic hold_due_q;
  logic [4:0] bound;
  logic [6:0] phase_words_q;
  logic [6:0] phase_bound;
  lock_state_e origin_q;
  lock_state_e return_q;
  logic return_due_q;
  logic [4:0] acq_words_q;
  logic [4:0] acq_total_q;
  logic [4:0] acq_bound;
  logic measured_q;
  logic first_measure;
  logic counted;
  logic tracking;
  logic was_tracking_q;

  assign in_hold = state == LOCK_HOLD || state == LOCK_HOLD_EXPIRED;
  assign bound   = (hold_limit_i <= 16'd8) ? 5'd1 : 5'(((hold_limit_i + 16'd3) >> 2) - 16'd1);
  assign phase_bound = 7'(PHASE_ACQ_TRIES) * ((phase_lock_words_i == '0) ? 7'd1 : 7'(phase_lock_words_i));
  assign acq_bound = (acq_timeout_i <= 16'd4) ? 5'd0 : 5'(((acq_timeout_i + 16'd3) >> 2) - 16'd1);
  assign counted = word_i && !in_hold && !hold_req_i &&
      (state == LOCK_FREQ_ACQ || state == LOCK_PHASE_ACQ);
  assign tracking = state == LOCK_TRACK || (in_hold && origin_q == LOCK_TRACK);
  assign first_measure = counted && fd2_launch_i && !measured_q;

  // The verdict queue empties whenever tracking begins or ends, so a committed loss verdict
  // reaches only a tracking loop and a no-progress verdict only an acquiring one
  always_comb begin
    if (loss_commit_i) assume (tracking);
    if (timeout_commit_i) assume (!tracking);
  end

  // Origin of the current hold, FREQ_ACQ once a restart belongs to one of its words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q <= LOCK_FREQ_ACQ;
      return_q <= LOCK_FREQ_ACQ;
      return_due_q <= 1'b0;
    end else begin
      if (clear_i || restart_i ||
          (word_i && (reacquire_req_i || loss_commit_i || timeout_commit_i))) begin
        origin_q <= LOCK_FREQ_ACQ;
      end else if (state_next == LOCK_HOLD && state != LOCK_HOLD) begin
        origin_q <= state;
      end
      return_due_q <= word_i && in_hold && !hold_req_i && !clear_i && !restart_i;
      if (reacquire_req_i || loss_commit_i || timeout_commit_i) begin
        return_q <= LOCK_FREQ_ACQ;
      end else if (state == LOCK_HOLD_EXPIRED && origin_q == LOCK_TRACK) begin
        return_q <= LOCK_PHASE_ACQ;
      end else begin
        return_q <= origin_q;
      end
    end
  end

  // Acquisition words outside HOLD since the first accepted distance, TRACK or restart, and
  // since TRACK or restart alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measured_q <= 1'b0;
      acq_words_q <= '0;
      acq_total_q <= '0;
    end else if (clear_i || restart_i || state == LOCK_TRACK) begin
      measured_q <= 1'b0;
      acq_words_q <= '0;
      acq_total_q <= '0;
    end else if (word_i && (reacquire || state_next == LOCK_TRACK)) begin
      measured_q <= 1'b0;
      acq_words_q <= '0;
      acq_total_q <= '0;
    end else begin
      if (first_measure) begin
        measured_q  <= 1'b1;
        acq_words_q <= '0;
      end else if (counted && !timeout_verdict && acq_words_q != '1) begin
        acq_words_q <= acq_words_q + 5'd1;
      end
      if (counted && !timeout_verdict && acq_total_q != '1) acq_total_q <= acq_total_q + 5'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_words_q <= '0;
      entered_from_q <= LOCK_FREQ_ACQ;
      previous_q <= LOCK_FREQ_ACQ;
      was_tracking_q <= 1'b0;
      exit_due_q <= 1'b0;
      hold_due_q <= 1'b0;
      phase_words_q <= '0;
    end else begin
      if (state != LOCK_HOLD) begin
        hold_words_q <= '0;
      end else if (word_i && hold_words_q != '1) begin
        hold_words_q <= hold_words_q + 5'd1;
      end
      if (state_next == LOCK_HOLD && state != LOCK_HOLD) entered_from_q <= state;
      previous_q <= clear_i ? LOCK_FREQ_ACQ : state;
      was_tracking_q <= !clear_i && tracking;
      exit_due_q <= word_i && in_hold && !hold_req_i && !clear_i;
      hold_due_q <= word_i && hold_req_i && !clear_i && !restart_i;
      if (clear_i || state_next != LOCK_PHASE_ACQ || (word_i && fd2_apply_i)) begin
        phase_words_q <= '0;
      end else if (word_i && state == LOCK_PHASE_ACQ) begin
        phase_words_q <= phase_words_q + 7'd1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (hold_words_q <= bound);
      assert (!exit_due_q || !in_hold);
      assert (!(previous_q == LOCK_HOLD && state == LOCK_TRACK) || entered_from_q == LOCK_TRACK);
      assert (!(previous_q == LOCK_HOLD_EXPIRED && state == LOCK_TRACK));
      assert (!hold_due_q || in_hold);
      assert (phase_words_q < phase_bound);
      if (word_i && state == LOCK_PHASE_ACQ && state_next == LOCK_TRACK)
        assert (phase_words_q + 7'd1 >= 7'(phase_lock_words_i));
      assert (!lost || was_tracking_q);
      assert (!return_due_q || state == return_q);
      assert (acq_words_q <= acq_bound);
      assert (acq_total_q <= 5'd2 * acq_bound + 5'd2);
      assert (!acq_restart || !was_tracking_q);
      assert (!loss_counted || (word_i && state == LOCK_TRACK && !in_hold && !hold_req_i));
    end
    if (rst_ni && word_i && in_hold && !reacquire_req_i && !loss_commit_i && !timeout_commit_i)
      assert (!flagged);
  end

endmodule
