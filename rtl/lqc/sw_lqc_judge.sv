// Judgement, settle count, re-init and restart of the lock-quality check.
// The first stage forms the limit products of a closing window, the second runs the
// per-word rules in word order: restart, loss of lock, settle, and for a closing word the
// blind test, the four limits, the escalation of a failure and the verdict. A verdict is
// held for REACH_WORDS words and erased when one of them ends a residual burst, because a
// short defect spoils decisions a few bits ahead of its burst. Outputs are registered.

`include "sw_assert.svh"

module sw_lqc_judge
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input  logic                   clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   soft_rst_i,
    input  logic                   load_i,
    input  logic             [3:0] load_settle_i,
    input  lqc_sums_t              sums_i,
    input  logic                   stale_i,
    input  logic                   baseline_frozen_i,
    output quality_verdict_t       verdict_o,
    output adapt_reinit_t          reinit_o,
    output logic                   restart_o,
    output logic                   quality_fail_o,
    output logic                   quality_reinit_o,
    output logic                   quality_restart_o,
    output logic                   quality_ok_o
);

  typedef logic [3:0] settle_t;
  typedef logic [HOLD_W-1:0] hold_t;

  // Limit stage
  /* verilator lint_off UNUSEDSIGNAL */  // the lane count is used through its products
  lqc_sums_t sums_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BOUND_W-1:0] mean_bound_q;
  logic [MSQ_BOUND_W-1:0] msq_bound_q;
  logic [BOUND_W-1:0] phase_bound_q;
  logic enough_q;

  // Rule state
  settle_t settle_q, settle_d;
  logic outstanding_q, outstanding_d;
  bit_index_t reinit_index_q, reinit_index_d;
  logic prev_locked_q, prev_locked_d;
  logic ok_q, ok_d;
  quality_verdict_t verdict_q, verdict_d;
  adapt_reinit_t reinit_q, reinit_d;
  logic fail_q, fail_d;
  hold_t hold_q, hold_d;
  escalation_e escalation_q, escalation_d;
  logic restart_q, restart_d;
  quality_verdict_t held_q, held_d;
  logic [1:0] held_wait_q, held_wait_d;
  quality_verdict_t closed;

  logic loss;
  logic offset_reinit;
  logic blind;
  logic judged;
  logic short_burst;
  logic fail_mean, fail_msq, fail_phase, fail_viol;
  logic settling;
  logic [S1_W-1:0] s1_magnitude;
  logic [P_W-1:0] phase_magnitude;
  settle_t settle_close;

  function automatic logic is_before(input bit_index_t a, input bit_index_t b);
    bit_index_t diff;
    diff = a - b;
    return diff[INDEX_W-1];
  endfunction

  // Limit products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
      mean_bound_q <= '0;
      msq_bound_q <= '0;
      phase_bound_q <= '0;
      enough_q <= 1'b0;
    end else if (soft_rst_i) begin
      sums_q <= '0;
      mean_bound_q <= '0;
      msq_bound_q <= '0;
      phase_bound_q <= '0;
      enough_q <= 1'b0;
    end else begin
      sums_q <= sums_i;
      mean_bound_q <= BOUND_W'(sums_i.cfg.mean_limit) * BOUND_W'(sums_i.mean_lanes);
      msq_bound_q <= MSQ_BOUND_W'(BOUND_W'(sums_i.cfg.msq_limit) * BOUND_W'(sums_i.lanes))
          << MSQ_SCALE_SHIFT;
      phase_bound_q <= BOUND_W'(sums_i.cfg.phase_limit) * BOUND_W'(sums_i.phase_count);
      enough_q <= (LANE_COUNT_W + 1)'(sums_i.lanes)
          >= ((LANE_COUNT_W + 1)'(2) << sums_i.cfg.window_shift);
    end
  end

  // Limit tests
  assign s1_magnitude = sums_q.s1[S1_W-1] ? S1_W'(-sums_q.s1) : S1_W'(sums_q.s1);
  assign phase_magnitude = sums_q.phase[P_W-1] ? P_W'(-sums_q.phase) : P_W'(sums_q.phase);
  assign fail_mean = s1_magnitude > S1_W'(mean_bound_q);
  assign fail_msq = sums_q.s2 > S2_W'(msq_bound_q);
  assign fail_phase = sums_q.phase_count != '0 && phase_magnitude > P_W'(phase_bound_q);
  assign fail_viol = sums_q.violations > sums_q.cfg.viol_limit;

  // Per-word rules
  always_comb begin
    settle_d = settle_q;
    outstanding_d = outstanding_q;
    reinit_index_d = reinit_index_q;
    prev_locked_d = prev_locked_q;
    ok_d = ok_q;
    verdict_d = '0;
    closed = '0;
    held_d = held_q;
    held_wait_d = held_wait_q;
    reinit_d = '0;
    fail_d = 1'b0;
    hold_d = hold_q;
    escalation_d = escalation_q;
    restart_d = 1'b0;
    settling = 1'b0;
    loss = 1'b0;
    offset_reinit = 1'b0;
    blind = 1'b0;
    judged = 1'b0;
    short_burst = 1'b0;
    settle_close = settle_q;

    if (sums_q.valid) begin
      if (sums_q.restart) begin
        settle_d = sums_q.cfg.settle_windows;
        hold_d = hold_t'(SETTLE_WORDS);
        escalation_d = ESCALATE_REINIT;
        outstanding_d = 1'b0;
        prev_locked_d = 1'b0;
        ok_d = 1'b0;
        held_d = '0;
      end

      // Held verdict
      if (held_d.valid) begin
        held_d.erase = held_d.erase || sums_q.burst;
        if (held_wait_d == 2'd1) begin
          verdict_d = held_d;
          ok_d = !held_d.erase;
          held_d = '0;
        end
        held_wait_d = held_wait_d - 1'b1;
      end

      // A frame-boundary switch loads the taps and levels of the new entry, so the settle
      // time starts again as after any other load
      if (sums_q.frame_switch) begin
        hold_d = hold_t'(SETTLE_WORDS);
        escalation_d = ESCALATE_REINIT;
      end

      // Loss of lock or a restart of acquisition, as flagged by the timing loop
      loss = sums_q.lost;
      if (loss) begin
        settle_d = sums_q.cfg.settle_windows;
        reinit_d.valid = 1'b1;
        reinit_d.baseline = 1'b1;
        reinit_d.taps = 1'b1;
        reinit_d.levels = 1'b1;
        reinit_d.index = sums_q.index + INDEX_W'(REINIT_LEAD_BITS);
        outstanding_d = 1'b1;
        reinit_index_d = reinit_d.index;
      end

      // A slicing offset restarts the baseline alone. A baseline frozen by software is left
      // as it is, because its fault must show in the mean test and be erased there.
      offset_reinit = !loss && sums_q.offset && !baseline_frozen_i;
      if (offset_reinit) begin
        settle_d = sums_q.cfg.settle_windows;
        reinit_d.valid = 1'b1;
        reinit_d.baseline = 1'b1;
        reinit_d.index = sums_q.index + INDEX_W'(REINIT_LEAD_BITS);
        outstanding_d = 1'b1;
        reinit_index_d = reinit_d.index;
      end
      if (!locked(sums_q.lock_state)) settle_d = sums_q.cfg.settle_windows;

      // Window verdict
      if (sums_q.close) begin
        settle_close = settle_d;
        blind = outstanding_d && is_before(sums_q.first, reinit_index_d);
        if (!blind) outstanding_d = 1'b0;
        short_burst = sums_q.bursts != '0 && sums_q.bursts <= BURST_COUNT_W'(BURST_WORDS_MAX);
        judged = !sums_q.acquiring && !sums_q.defect && !short_burst && !blind && enough_q;
        settling = hold_d != '0;
        if (judged) begin
          hold_d = (hold_d > hold_t'(sums_q.words)) ? hold_d - hold_t'(sums_q.words) : '0;
        end
        closed.valid = 1'b1;
        closed.last  = sums_q.index + INDEX_W'(LANES - 1);
        if (judged && (fail_mean || fail_msq || fail_phase || fail_viol)) begin
          closed.erase = 1'b1;
          fail_d = 1'b1;
          settle_d = sums_q.cfg.settle_windows;

          // A residual out of range after the settle time re-inits the taps and levels
          // first and restarts acquisition next. A mean failure alone leaves the baseline,
          // because a baseline restarted with the timing loop in TRACK broke lock on the
          // model. The restart's re-init of every loop comes from the loss of lock it causes.
          if ((fail_mean || fail_msq) && !settling) begin
            if (escalation_d == ESCALATE_REINIT) begin
              if (fail_msq) begin
                reinit_d.valid  = 1'b1;
                reinit_d.taps   = 1'b1;
                reinit_d.levels = 1'b1;
                reinit_d.index  = sums_q.index + INDEX_W'(REINIT_LEAD_BITS);
                outstanding_d   = 1'b1;
                reinit_index_d  = reinit_d.index;
              end
              hold_d = hold_t'(SETTLE_WORDS);
              escalation_d = ESCALATE_RESTART;
            end else if (escalation_d == ESCALATE_RESTART) begin
              restart_d = 1'b1;
              hold_d = hold_t'(SETTLE_WORDS);
              escalation_d = ESCALATE_SPENT;
            end
          end
        end else if (judged) begin
          closed.erase = settle_d != '0;
          // Only a window that lets its bits through rearms the escalation
          if (settle_d != '0) settle_d = settle_d - 1'b1;
          else if (sums_q.bursts == '0) escalation_d = ESCALATE_REINIT;
        end else begin
          closed.erase = 1'b1;
        end
        if (sums_q.bursts != '0) closed.erase = 1'b1;

        // A window that closed on a word the framer has flushed covers no bit it holds
        if (!stale_i) begin
          held_d = closed;
          held_wait_d = 2'(REACH_WORDS);
        end
      end

      if (reinit_d.valid) hold_d = hold_t'(SETTLE_WORDS);
      prev_locked_d = locked(sums_q.lock_state);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '1;
      outstanding_q <= 1'b0;
      reinit_index_q <= '0;
      prev_locked_q <= 1'b0;
      ok_q <= 1'b0;
      verdict_q <= '0;
      reinit_q <= '0;
      fail_q <= 1'b0;
      hold_q <= hold_t'(SETTLE_WORDS);
      escalation_q <= ESCALATE_REINIT;
      restart_q <= 1'b0;
      held_q <= '0;
      held_wait_q <= '0;
    end else if (soft_rst_i) begin
      settle_q <= '1;
      outstanding_q <= 1'b0;
      reinit_index_q <= '0;
      prev_locked_q <= 1'b0;
      ok_q <= 1'b0;
      verdict_q <= '0;
      reinit_q <= '0;
      fail_q <= 1'b0;
      hold_q <= hold_t'(SETTLE_WORDS);
      escalation_q <= ESCALATE_REINIT;
      restart_q <= 1'b0;
      held_q <= '0;
      held_wait_q <= '0;
    end else begin
      settle_q <= load_i ? load_settle_i : settle_d;
      hold_q <= load_i ? hold_t'(SETTLE_WORDS) : hold_d;
      escalation_q <= load_i ? ESCALATE_REINIT : escalation_d;
      restart_q <= restart_d;
      outstanding_q <= outstanding_d;
      reinit_index_q <= reinit_index_d;
      prev_locked_q <= prev_locked_d;
      ok_q <= ok_d;
      verdict_q <= verdict_d;
      reinit_q <= reinit_d;
      fail_q <= fail_d;
      held_q <= held_d;
      held_wait_q <= held_wait_d;
    end
  end

  assign verdict_o = verdict_q;
  assign reinit_o = reinit_q;
  assign quality_fail_o = fail_q;
  assign quality_reinit_o = reinit_q.valid;
  assign restart_o = restart_q;
  assign quality_restart_o = restart_q;
  assign quality_ok_o = ok_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // Previous verdict and the words since, for the coverage check
  logic have_last_q;
  bit_index_t last_q;
  logic dense_q;
  bit_index_t prev_index_q;
  logic prev_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= 1'b0;
      last_q <= '0;
      dense_q <= 1'b0;
      prev_index_q <= '0;
      prev_valid_q <= 1'b0;
    end else if (soft_rst_i) begin
      have_last_q <= 1'b0;
      last_q <= '0;
      dense_q <= 1'b0;
      prev_index_q <= '0;
      prev_valid_q <= 1'b0;
    end else if (sums_q.valid) begin
      prev_index_q <= sums_q.index;
      prev_valid_q <= 1'b1;
      if (sums_q.restart) begin
        have_last_q <= 1'b0;
        dense_q <= 1'b0;
      end else if (sums_q.close) begin
        have_last_q <= 1'b1;
        last_q <= closed.last;
        dense_q <= 1'b1;
      end else if (!(prev_valid_q && sums_q.index == prev_index_q + INDEX_W'(LANES))) begin
        dense_q <= 1'b0;
      end
    end
  end

  // A restart since the last unflagged verdict, load, switch word or tagged word
  logic restarted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (soft_rst_i || load_i) begin
      restarted_q <= 1'b0;
    end else if (restart_d) begin
      restarted_q <= 1'b1;
    end else if (sums_q.valid && (sums_q.restart || sums_q.frame_switch
                                  || (closed.valid && !closed.erase))) begin
      restarted_q <= 1'b0;
    end
  end

  `SW_ASSERT(OneRestartUntilRearmed_A, !(restart_d && restarted_q))

  // Consecutive windows of dense words leave no bit uncovered and none twice
  `SW_ASSERT(
      VerdictsAdjoin_A,
      !(sums_q.valid && sums_q.close && !sums_q.restart && have_last_q && dense_q && sums_q.index == prev_index_q + INDEX_W'(LANES)) || sums_q.first == last_q + 1'b1)
`endif
  `SW_ASSERT(SettleClamped_A, !sums_q.valid || sums_q.cfg.settle_windows >= 4'(LQC_SETTLE_MIN))
  `SW_ASSERT(NoPassWhileSettling_A, !(closed.valid && !closed.erase) || settle_close == '0)
  `SW_ASSERT(PassOnlyJudged_A, !(closed.valid && !closed.erase) || judged)
  `SW_ASSERT(FailErases_A, !fail_d || (closed.valid && closed.erase))
  `SW_ASSERT(ShortBurstNotJudged_A, !short_burst || !judged)
  `SW_ASSERT(BurstErasesWindow_A, !(closed.valid && sums_q.bursts != '0) || closed.erase)
  `SW_ASSERT(BurstErasesHeld_A, !(sums_q.valid && sums_q.burst && verdict_d.valid) || verdict_d.erase)
  `SW_ASSERT(HeldOnceAtATime_A, !(closed.valid && held_q.valid && held_wait_q != 2'd1) || sums_q.restart)
  `SW_ASSERT(BlindNotJudged_A, !blind || !judged)
  `SW_ASSERT(DefectNotJudged_A, !(sums_q.close && sums_q.defect) || !judged)
  `SW_ASSERT(ReinitLeads_A,
             !reinit_d.valid || reinit_d.index == sums_q.index + INDEX_W'(REINIT_LEAD_BITS))
  `SW_ASSERT(ReinitSettles_A, !reinit_d.valid || settle_d == sums_q.cfg.settle_windows)
  `SW_ASSERT(SettleNoReinit_A, !(reinit_d.valid && !loss && !offset_reinit) || !settling)
  `SW_ASSERT(OffsetReinitBlind_A, !(offset_reinit && sums_q.close) || blind)
  `SW_ASSERT(FrozenBaselineKept_A, !(reinit_d.valid && reinit_d.baseline && !loss) || !baseline_frozen_i)
  `SW_ASSERT(SettleNoRestart_A, !restart_d || !settling)
  `SW_ASSERT(
      FrameSwitchRearms_A,
      !(sums_q.valid && sums_q.frame_switch) || (escalation_d == ESCALATE_REINIT && !restart_d && !(reinit_d.valid && !loss && !offset_reinit)))
  `SW_ASSERT(ReinitLoadsSettle_A, !(reinit_d.valid || restart_d) || hold_d == hold_t'(SETTLE_WORDS))
  `SW_ASSERT(OkFollowsVerdict_A, !verdict_q.valid || quality_ok_o == !verdict_q.erase)
  `SW_ASSERT_KNOWN(FailKnown_A, quality_fail_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
