// Lock state machine of the timing loop.
// It moves through FREQ_ACQ, PHASE_ACQ and TRACK on per-word evidence, enters HOLD on
// every freeze request and remembers the state it came from, so a defect during
// acquisition returns to acquisition and only a loop that was tracking goes back to TRACK.
// Lock and loss of lock are decided on windows of words rather than single words, so a
// noisy but locked loop still reaches TRACK and one that keeps slipping never does. The loss
// windows of TRACK are summed in the verdict queue, and loss and no-progress verdicts act
// only once the queue has committed them, after the defect detector has marked the same words.

`include "sw_assert.svh"

module sw_tl_lock_fsm
  import sw_pkg::*;
  import sw_tl_pkg::*;
(
    input  logic                     clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     clear_i,
    input  logic                     restart_i,
    input  logic                     word_i,
    input  logic                     reacquire_req_i,
    input  logic                     hold_req_i,
    input  logic                     quiet_i,
    input  logic        [CNT3_W-1:0] transitions_i,
    input  logic        [CNT3_W-1:0] poor_errors_i,
    input  logic        [  CNT3_W:0] violations_i,
    input  logic        [CNT3_W-1:0] slow_slips_i,
    input  logic        [CNT3_W-1:0] fast_slips_i,
    input  logic                     frame_lost_i,
    input  logic                     fd2_apply_i,
    input  logic                     fd2_launch_i,
    input  logic                     loss_commit_i,
    input  logic                     timeout_commit_i,
    input  logic        [       7:0] freq_lock_words_i,
    input  logic        [       7:0] phase_lock_words_i,
    input  logic        [       7:0] loss_viol_limit_i,
    input  logic        [       7:0] loss_window_i,
    input  logic        [      15:0] hold_limit_i,
    input  logic        [      15:0] acq_timeout_i,
    output lock_state_e              state_o,
    output lock_state_e              state_next_o,
    output logic                     held_o,
    output logic                     hold_entry_o,
    output logic                     lock_acquired_o,
    output logic                     lock_lost_o,
    output logic                     hold_expired_o,
    output logic                     reacquire_o,
    output logic                     lost_o,
    output logic                     acq_restart_o,
    output logic                     counted_o,
    output logic                     timeout_verdict_o,
    output logic                     flush_o
);

  localparam logic [HOLD_BITS_W-1:0] BITS_PER_WORD = HOLD_BITS_W'(LANES);

  lock_state_e state_q, state_d;
  lock_state_e stored_q, stored_d;
  logic [HOLD_BITS_W-1:0] hold_bits_q, hold_bits_d;
  logic [7:0] quiet_q, quiet_d;
  logic [7:0] lock_q, lock_d;
  logic [7:0] loss_q, loss_d;
  logic [7:0] window_q, window_d;
  logic signed [BALANCE_W-1:0] lock_balance_q, lock_balance_d;
  logic signed [BALANCE_W-1:0] slip_balance_q, slip_balance_d;
  logic [4:0] settle_q, settle_d;
  logic [TRIES_W-1:0] fail_count_q, fail_count_d;
  logic acquired_q, acquired_d;
  logic lost_q, lost_d;
  logic expired_q, expired_d;
  logic [HOLD_BITS_W-1:0] acq_bits_q, acq_bits_d;
  logic acq_measured_q, acq_measured_d;
  logic acq_restart_q;

  logic in_hold;
  logic held;
  logic [HOLD_BITS_W:0] hold_bits_next;
  logic [8:0] quiet_next, lock_next, loss_next, window_next;
  logic [7:0] quiet_sat, lock_sat, loss_sat, window_sat;
  logic signed [BALANCE_W-1:0] lock_balance_next, slip_balance_next;
  logic lock_pass;
  logic settled;
  logic last_try;
  lock_state_e word_next;
  logic [HOLD_BITS_W:0] acq_bits_next;
  logic acq_counting;
  logic first_measure;
  logic timeout;
  logic reacquire;
  logic tracking_q;
  logic tracking_d;
  logic committed_loss;

  assign in_hold = (state_q == LOCK_HOLD) || (state_q == LOCK_HOLD_EXPIRED);
  assign held = in_hold || hold_req_i;
  assign hold_bits_next = {1'b0, hold_bits_q} + {1'b0, BITS_PER_WORD};
  assign acq_bits_next = {1'b0, acq_bits_q} + {1'b0, BITS_PER_WORD};
  assign tracking_q = state_q == LOCK_TRACK || (in_hold && stored_q == LOCK_TRACK);
  assign committed_loss = word_i && loss_commit_i;

  // Counter candidates
  always_comb begin
    quiet_next = quiet_i ? {1'b0, quiet_q} + 9'd1 : 9'd0;
    lock_next = {1'b0, lock_q} + 9'd1;
    loss_next = {1'b0, loss_q} + 9'(violations_i);
    window_next = {1'b0, window_q} + 9'd1;

    quiet_sat = quiet_next[8] ? 8'hFF : quiet_next[7:0];
    lock_sat = lock_next[8] ? 8'hFF : lock_next[7:0];
    loss_sat = loss_next[8] ? 8'hFF : loss_next[7:0];
    window_sat = window_next[8] ? 8'hFF : window_next[7:0];
  end

  // Lock window balances, one step per transition
  always_comb begin
    lock_balance_next = lock_balance_q + $signed(BALANCE_W'({poor_errors_i, 1'b0})) -
        $signed(BALANCE_W'(transitions_i));
    slip_balance_next = slip_balance_q + $signed(BALANCE_W'(slow_slips_i)) -
        $signed(BALANCE_W'(fast_slips_i));
    lock_pass = lock_balance_next <= -BALANCE_W'(LOCK_MARGIN) &&
        slip_balance_next <= BALANCE_W'(LOCK_SLIP_LIMIT) &&
        slip_balance_next >= -BALANCE_W'(LOCK_SLIP_LIMIT);
    settled = settle_q == 5'(TRACK_SETTLE_WORDS);
    last_try = fail_count_q >= TRIES_W'(PHASE_ACQ_TRIES - 1);
  end

  // Transitions
  always_comb begin
    state_d = state_q;
    stored_d = stored_q;
    hold_bits_d = hold_bits_q;
    quiet_d = quiet_q;
    lock_d = lock_q;
    loss_d = loss_q;
    window_d = window_q;
    lock_balance_d = lock_balance_q;
    slip_balance_d = slip_balance_q;
    settle_d = settle_q;
    fail_count_d = fail_count_q;
    acquired_d = 1'b0;
    lost_d = 1'b0;
    expired_d = 1'b0;
    acq_bits_d = acq_bits_q;
    acq_measured_d = acq_measured_q;
    hold_entry_o = 1'b0;
    word_next = state_q;
    acq_counting = 1'b0;
    first_measure = 1'b0;
    timeout = 1'b0;
    reacquire = 1'b0;

    if (word_i) begin
      unique case (state_q)
        LOCK_HOLD: begin
          if (!hold_req_i) begin
            state_d = stored_q;
          end else if (hold_bits_next >= {2'b00, hold_limit_i}) begin
            state_d   = LOCK_HOLD_EXPIRED;
            expired_d = 1'b1;
          end
          if (hold_req_i) begin
            hold_bits_d = hold_bits_next[HOLD_BITS_W] ? '1 : hold_bits_next[HOLD_BITS_W-1:0];
          end
        end

        LOCK_HOLD_EXPIRED: begin
          // A loop that was tracking has lost its phase, an acquiring one carries on
          if (!hold_req_i) state_d = (stored_q == LOCK_TRACK) ? LOCK_PHASE_ACQ : stored_q;
        end

        default: begin
          if (hold_req_i) begin
            state_d = LOCK_HOLD;
            stored_d = state_q;
            hold_bits_d = BITS_PER_WORD;
            hold_entry_o = 1'b1;
          end else if (state_q == LOCK_FREQ_ACQ) begin
            quiet_d = quiet_sat;
            // Stop stage 1 once a frame length was measured, or it pulls the integrator away
            if (fd2_apply_i || quiet_sat >= freq_lock_words_i) state_d = LOCK_PHASE_ACQ;
          end else if (state_q == LOCK_PHASE_ACQ) begin
            lock_d = lock_sat;
            loss_d = loss_sat;
            window_d = window_sat;
            lock_balance_d = lock_balance_next;
            slip_balance_d = slip_balance_next;
            if (loss_sat > loss_viol_limit_i) begin
              state_d = LOCK_FREQ_ACQ;
            end else if (fd2_apply_i) begin
              // The window so far saw the old frequency, so a stage-2 step restarts it
              // without counting a failed try
              lock_d = '0;
              lock_balance_d = '0;
              slip_balance_d = '0;
            end else if (lock_sat >= phase_lock_words_i) begin
              if (lock_pass) begin
                state_d = LOCK_TRACK;
                acquired_d = 1'b1;
              end else if (last_try) begin
                // Stage 1 probably stopped at the wrong frequency. The integrator is kept.
                state_d = LOCK_FREQ_ACQ;
              end else begin
                lock_d = '0;
                lock_balance_d = '0;
                slip_balance_d = '0;
                fail_count_d = fail_count_q + 1'b1;
              end
            end
          end else begin
            settle_d = settled ? settle_q : settle_q + 5'd1;
            if (frame_lost_i && settled) begin
              state_d = LOCK_FREQ_ACQ;
              lost_d  = 1'b1;
            end
          end
        end
      endcase

      // Committed loss of lock. In a hold that came from TRACK it changes only the return.
      if (committed_loss) begin
        lost_d = 1'b1;
        if (state_d == LOCK_HOLD || state_d == LOCK_HOLD_EXPIRED) begin
          stored_d = LOCK_FREQ_ACQ;
        end else begin
          state_d = LOCK_FREQ_ACQ;
        end
      end

      // No-progress timer and restart from the nominal period. Only the first accepted
      // stage-2 distance restarts the timer, because an acquisition that cycles between
      // FREQ_ACQ and PHASE_ACQ keeps measuring frames.
      word_next = state_d;
      acq_counting = !held && (state_q == LOCK_FREQ_ACQ || state_q == LOCK_PHASE_ACQ);
      first_measure = acq_counting && fd2_launch_i && !acq_measured_q;
      timeout = acq_counting && !first_measure && word_next != LOCK_TRACK &&
          acq_bits_next >= {2'b00, acq_timeout_i};
      reacquire = reacquire_req_i || timeout_commit_i;
      if (reacquire) begin
        stored_d   = LOCK_FREQ_ACQ;
        acquired_d = 1'b0;
        // A freeze request still means HOLD, which then returns to FREQ_ACQ
        if (!hold_req_i) begin
          state_d = LOCK_FREQ_ACQ;
          hold_bits_d = '0;
        end
      end

      if (reacquire || word_next == LOCK_TRACK || state_q == LOCK_TRACK) begin
        acq_bits_d = '0;
        acq_measured_d = 1'b0;
      end else if (first_measure) begin
        acq_bits_d = '0;
        acq_measured_d = 1'b1;
      end else if (acq_counting) begin
        acq_bits_d = acq_bits_next[HOLD_BITS_W] ? '1 : acq_bits_next[HOLD_BITS_W-1:0];
      end

      // Counters restart on held words and state changes
      if (held || reacquire || state_d != state_q) begin
        quiet_d = '0;
        lock_d = '0;
        loss_d = '0;
        window_d = '0;
        lock_balance_d = '0;
        slip_balance_d = '0;
        settle_d = '0;
        fail_count_d = '0;
      end else if (window_d >= loss_window_i) begin
        window_d = '0;
        loss_d   = '0;
      end
    end

    if (restart_i) begin
      state_d = LOCK_FREQ_ACQ;
      stored_d = LOCK_FREQ_ACQ;
      hold_bits_d = '0;
      quiet_d = '0;
      lock_d = '0;
      loss_d = '0;
      window_d = '0;
      lock_balance_d = '0;
      slip_balance_d = '0;
      settle_d = '0;
      fail_count_d = '0;
      acq_bits_d = '0;
      acq_measured_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LOCK_FREQ_ACQ;
      stored_q <= LOCK_FREQ_ACQ;
      hold_bits_q <= '0;
      quiet_q <= '0;
      lock_q <= '0;
      loss_q <= '0;
      window_q <= '0;
      lock_balance_q <= '0;
      slip_balance_q <= '0;
      settle_q <= '0;
      fail_count_q <= '0;
      acquired_q <= 1'b0;
      lost_q <= 1'b0;
      expired_q <= 1'b0;
      acq_bits_q <= '0;
      acq_measured_q <= 1'b0;
      acq_restart_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= LOCK_FREQ_ACQ;
      stored_q <= LOCK_FREQ_ACQ;
      hold_bits_q <= '0;
      quiet_q <= '0;
      lock_q <= '0;
      loss_q <= '0;
      window_q <= '0;
      lock_balance_q <= '0;
      slip_balance_q <= '0;
      settle_q <= '0;
      fail_count_q <= '0;
      acquired_q <= 1'b0;
      lost_q <= 1'b0;
      expired_q <= 1'b0;
      acq_bits_q <= '0;
      acq_measured_q <= 1'b0;
      acq_restart_q <= 1'b0;
    end else begin
      state_q <= state_d;
      stored_q <= stored_d;
      hold_bits_q <= hold_bits_d;
      quiet_q <= quiet_d;
      lock_q <= lock_d;
      loss_q <= loss_d;
      window_q <= window_d;
      lock_balance_q <= lock_balance_d;
      slip_balance_q <= slip_balance_d;
      settle_q <= settle_d;
      fail_count_q <= fail_count_d;
      acquired_q <= acquired_d;
      lost_q <= lost_d;
      expired_q <= expired_d;
      acq_bits_q <= acq_bits_d;
      acq_measured_q <= acq_measured_d;
      acq_restart_q <= word_i && timeout_commit_i;
    end
  end

  assign state_o = state_q;
  assign state_next_o = state_d;
  assign held_o = held;
  assign lock_acquired_o = acquired_q;
  assign lock_lost_o = lost_q;
  assign hold_expired_o = expired_q;
  assign reacquire_o = reacquire;
  assign lost_o = lost_d || reacquire;
  assign acq_restart_o = acq_restart_q;

  // Verdicts of this word for the queue, which empties whenever tracking or the timer restarts
  assign tracking_d = state_d == LOCK_TRACK ||
      ((state_d == LOCK_HOLD || state_d == LOCK_HOLD_EXPIRED) && stored_d == LOCK_TRACK);
  assign counted_o = word_i && state_q == LOCK_TRACK && !held;
  assign timeout_verdict_o = timeout;
  assign flush_o = word_i && (tracking_d != tracking_q || first_measure || reacquire);

`ifndef SYNTHESIS
  localparam int PHASE_WORDS_W = 11;

  // Bound and origin trackers for the HOLD and PHASE_ACQ properties
  logic [HOLD_BITS_W-1:0] hold_words_q;
  lock_state_e entered_from_q;
  logic exit_due_q;
  logic [15:0] limit_q;
  logic [HOLD_BITS_W-1:0] hold_bound;
  logic [PHASE_WORDS_W-1:0] phase_words_q;
  logic [7:0] lock_words_q;
  logic [PHASE_WORDS_W-1:0] phase_bound;

  assign hold_bound = (hold_limit_i <= 16'd8) ? HOLD_BITS_W'(1) :
      HOLD_BITS_W'((hold_limit_i + 16'd3) >> 2) - HOLD_BITS_W'(1);
  assign phase_bound = PHASE_WORDS_W'(PHASE_ACQ_TRIES) *
      ((phase_lock_words_i == 8'd0) ? PHASE_WORDS_W'(1) : PHASE_WORDS_W'(phase_lock_words_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_words_q <= '0;
      entered_from_q <= LOCK_FREQ_ACQ;
      exit_due_q <= 1'b0;
      limit_q <= '0;
    end else begin
      // The bound holds for a constant limit, so a mode load restarts the count
      limit_q <= hold_limit_i;
      if (state_q != LOCK_HOLD || hold_limit_i != limit_q) begin
        hold_words_q <= '0;
      end else if (word_i && hold_words_q != '1) begin
        hold_words_q <= hold_words_q + 1'b1;
      end
      if (state_d == LOCK_HOLD && state_q != LOCK_HOLD) entered_from_q <= state_q;
      exit_due_q <= word_i && in_hold && !hold_req_i && !clear_i;
    end
  end

  // Words of the current PHASE_ACQ stay since entry or the last stage-2 step, restarted
  // when the window length changes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_words_q <= '0;
      lock_words_q  <= '0;
    end else begin
      lock_words_q <= phase_lock_words_i;
      if (clear_i || state_d != LOCK_PHASE_ACQ || phase_lock_words_i != lock_words_q ||
          (word_i && fd2_apply_i)) begin
        phase_words_q <= '0;
      end else if (word_i && state_q == LOCK_PHASE_ACQ) begin
        phase_words_q <= phase_words_q + 1'b1;
      end
    end
  end

  // PHASE_ACQ words since entry or the last stage-2 step, kept across window length changes
  logic [7:0] step_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_words_q <= '0;
    end else if (clear_i || state_d != LOCK_PHASE_ACQ || (word_i && fd2_apply_i)) begin
      step_words_q <= '0;
    end else if (word_i && state_q == LOCK_PHASE_ACQ && step_words_q != '1) begin
      step_words_q <= step_words_q + 1'b1;
    end
  end

  // Return state of the current hold, and acquisition words since the timer last restarted
  lock_state_e origin_q;
  lock_state_e return_q;
  logic return_due_q;
  logic [15:0] timeout_q;
  logic [HOLD_BITS_W-1:0] acq_words_q;
  logic [HOLD_BITS_W-1:0] acq_bound;

  assign acq_bound = (acq_timeout_i <= 16'd4) ? '0 :
      HOLD_BITS_W'((17'(acq_timeout_i) + 17'd3) >> 2) - HOLD_BITS_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q <= LOCK_FREQ_ACQ;
      return_q <= LOCK_FREQ_ACQ;
      return_due_q <= 1'b0;
    end else begin
      if (clear_i || restart_i || (word_i && (reacquire_req_i || timeout_commit_i)) ||
          committed_loss) begin
        origin_q <= LOCK_FREQ_ACQ;
      end else if (state_d == LOCK_HOLD && state_q != LOCK_HOLD) begin
        origin_q <= state_q;
      end
      return_due_q <= word_i && in_hold && !hold_req_i && !clear_i && !restart_i;
      if (reacquire_req_i || loss_commit_i || timeout_commit_i) begin
        return_q <= LOCK_FREQ_ACQ;
      end else if (state_q == LOCK_HOLD_EXPIRED && origin_q == LOCK_TRACK) begin
        return_q <= LOCK_PHASE_ACQ;
      end else begin
        return_q <= origin_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q   <= '0;
      acq_words_q <= '0;
    end else begin
      timeout_q <= acq_timeout_i;
      if (clear_i || restart_i || state_q == LOCK_TRACK || acq_timeout_i != timeout_q) begin
        acq_words_q <= '0;
      end else if (word_i && (reacquire || first_measure || word_next == LOCK_TRACK)) begin
        acq_words_q <= '0;
      end else if (word_i && acq_counting && !timeout && acq_words_q != '1) begin
        acq_words_q <= acq_words_q + 1'b1;
      end
    end
  end

  `SW_ASSERT(HoldReturnsToOrigin_A, return_due_q |-> state_q == return_q)
  `SW_ASSERT(AcqTimerBound_A, acq_timeout_i == timeout_q |-> acq_words_q <= acq_bound)
  `SW_ASSERT(HoldReturnNotLost_A, word_i && in_hold && !reacquire_req_i && !loss_commit_i &&
             !timeout_commit_i |-> !lost_o)
  `SW_ASSERT(LossOnlyWhenTracking_A, committed_loss |-> tracking_q)
  `SW_ASSERT(CountedInTrack_A, counted_o |-> word_i && state_q == LOCK_TRACK && !held)
  `SW_ASSERT(HoldBound_A, hold_limit_i == limit_q |-> hold_words_q <= hold_bound)
  `SW_ASSERT(HoldExitNow_A, exit_due_q |-> !in_hold)
  `SW_ASSERT(HoldToTrackOnlyFromTrack_A,
             (state_q == LOCK_HOLD && state_d == LOCK_TRACK) |-> entered_from_q == LOCK_TRACK)
  `SW_ASSERT(ExpiredNeverTrack_A, state_q == LOCK_HOLD_EXPIRED |-> state_d != LOCK_TRACK)
  `SW_ASSERT(RequestMeansHold_A,
             word_i && hold_req_i && !restart_i && !clear_i |=>
             state_q == LOCK_HOLD || state_q == LOCK_HOLD_EXPIRED)
  // Monitors skip held words and start clean at HOLD entry and exit
  `SW_ASSERT(MonitorsClearOnHold_A,
             word_i && (held || state_d != state_q) && !restart_i && !clear_i |=>
             quiet_q == '0 && lock_q == '0 && loss_q == '0 && window_q == '0 &&
             lock_balance_q == '0 && slip_balance_q == '0 && settle_q == '0 &&
             fail_count_q == '0)
  `SW_ASSERT_KNOWN(StateKnown_A, state_q)
  // A window sums at most 255 words of four transitions
  `SW_ASSERT(LockBalanceRange_A, lock_balance_q >= -1020 && lock_balance_q <= 1020)
  `SW_ASSERT(SlipBalanceRange_A, slip_balance_q >= -1020 && slip_balance_q <= 1020)
  `SW_ASSERT(SettleRange_A, settle_q <= 5'(TRACK_SETTLE_WORDS))
  `SW_ASSERT(FailCountRange_A, fail_count_q < TRIES_W'(PHASE_ACQ_TRIES))
  `SW_ASSERT(PhaseAcqBound_A, phase_lock_words_i == lock_words_q |-> phase_words_q < phase_bound)
  `SW_ASSERT(RetryIsNoLoss_A, !tracking_q |-> !lost_d)
  `SW_ASSERT(FullWindowBeforeTrack_A,
             word_i && state_q == LOCK_PHASE_ACQ && state_d == LOCK_TRACK |->
             9'(step_words_q) + 9'd1 >= 9'(phase_lock_words_i))
`endif

endmodule
