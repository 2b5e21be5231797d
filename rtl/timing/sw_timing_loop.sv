// Timing loop: phase and frequency detection, PI filter and lock state machine.
// Decision words are measured in one clock and filtered in the next, so a word reaches
// nco_ctrl_o two clocks after it arrives. Framer events (found syncs and frame losses) and
// restart requests wait in a pending register for the next processed word. The lock state
// after each word's step travels with the word to the framer input as its kind.

`include "sw_assert.svh"

module sw_timing_loop
  import sw_pkg::*;
  import sw_tl_pkg::*;
#(
    parameter int VERDICT_WORDS  = 12,
    parameter int VERDICT_CLOCKS = 4
) (
    input  logic                          clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          soft_rst_i,
    // Only load_active, switch_now and a few mode fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_ctrl_t                    mode_ctrl_i,
    input  mode_cfg_t                     cfg_active_i,
    input  mode_cfg_t                     cfg_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  decision_word_t                decision_i,
    input  sync_event_t                   sync_i,
    input  logic                          frame_lost_i,
    input  logic                          restart_i,
    input  logic                          hold_req_i,
    input  logic                          mark_valid_i,
    input  bit_index_t                    mark_index_i,
    input  logic                          defect_mark_i,
    output nco_ctrl_t                     nco_ctrl_o,
    output lock_state_e                   lock_state_o,
    output logic signed      [FREQ_W-1:0] freq_o,
    output logic                          lock_acquired_o,
    output logic                          lock_lost_o,
    output logic                          hold_expired_o,
    output logic                          acq_restart_o,
    output phase_err_t                    phase_err_o,
    output timing_residual_t              residual_o,
    output logic                          word_kind_valid_o,
    output lock_state_e                   word_kind_o
);

  /* verilator lint_off UNUSEDSIGNAL */  // picks a few fields of the whole entry
  function automatic tl_work_t work_from(input mode_cfg_t cfg);
    tl_work_t work;
    work.tl = cfg.tl;
    work.frame_len = cfg.framer.frame_len;
    return work;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The timer starts at its clamp even before the first load, as the mode entry does
  function automatic tl_work_t reset_work();
    tl_work_t work;
    work = '0;
    work.tl.acq_timeout = 16'(ACQ_TIMEOUT_MIN);
    return work;
  endfunction

  localparam tl_work_t RESET_WORK = reset_work();

  tl_work_t work_q, work_d;
  sync_event_t pending_sync_q, pending_sync_d;
  logic pending_lost_q, pending_lost_d;
  logic pending_restart_q, pending_restart_d;
  logic reacquire_req_q;

  logic ignore;
  logic word;
  logic restart;
  sync_event_t word_sync;
  logic word_lost;
  logic word_restart;

  tl_meas_t meas;
  phase_err_t phase_err_q;
  lock_state_e state, state_next;
  logic held, hold_entry;
  logic fd2_apply;
  logic fd2_launch;
  logic reacquire;
  logic lost;

  logic seen_q;
  bit_index_t seen_index_q;
  logic counted;
  logic timeout_verdict;
  logic verdict_flush;
  logic loss_pending;
  logic timeout_pending;
  timing_residual_t residual_q, residual_d;

  typedef struct packed {
    bit_index_t  index;
    lock_state_e kind;
  } kind_entry_t;

  kind_entry_t kind_in;
  kind_entry_t kind_out;
  logic kind_valid;

  assign ignore = soft_rst_i | mode_ctrl_i.load_active | mode_ctrl_i.switch_now;
  assign word = decision_i.valid && !ignore;
  assign restart = mode_ctrl_i.switch_now && !soft_rst_i;

  // Working copy
  always_comb begin
    work_d = work_q;
    if (mode_ctrl_i.load_active) begin
      work_d = work_from(cfg_active_i);
    end else if (mode_ctrl_i.switch_now) begin
      work_d = work_from(cfg_pending_i);
    end else if (word && decision_i.tag.active) begin
      work_d = work_from(cfg_pending_i);
    end
  end

  // Framer events wait for the next processed word
  always_comb begin
    word_sync = sync_i.valid ? sync_i : pending_sync_q;
    word_lost = frame_lost_i || pending_lost_q;
    word_restart = restart_i || pending_restart_q;
    pending_sync_d = pending_sync_q;
    pending_lost_d = pending_lost_q;
    pending_restart_d = pending_restart_q;
    if (restart || word) begin
      pending_sync_d = '0;
      pending_lost_d = 1'b0;
      pending_restart_d = 1'b0;
    end else begin
      if (sync_i.valid) pending_sync_d = sync_i;
      if (frame_lost_i) pending_lost_d = 1'b1;
      if (restart_i) pending_restart_d = 1'b1;
    end
    if (!word) begin
      word_sync = '0;
      word_lost = 1'b0;
      word_restart = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= RESET_WORK;
      pending_sync_q <= '0;
      pending_lost_q <= 1'b0;
      pending_restart_q <= 1'b0;
    end else if (soft_rst_i) begin
      work_q <= RESET_WORK;
      pending_sync_q <= '0;
      pending_lost_q <= 1'b0;
      pending_restart_q <= 1'b0;
    end else begin
      work_q <= work_d;
      pending_sync_q <= pending_sync_d;
      pending_lost_q <= pending_lost_d;
      pending_restart_q <= pending_restart_d;
    end
  end

  // Restart request of the word in the detector stage, cleared with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reacquire_req_q <= 1'b0;
    end else if (soft_rst_i || restart) begin
      reacquire_req_q <= 1'b0;
    end else begin
      reacquire_req_q <= word_restart;
    end
  end

  // A tagged word is blank in the detector, which then ignores its limits. They come from
  // the working copy so that the tag stays off the run-length and slip compares.
  sw_tl_detector u_detector (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (soft_rst_i),
      .restart_i   (restart),
      .word_i      (word),
      .decision_i  (decision_i),
      .hold_req_i  (hold_req_i),
      .run_min_i   (work_q.tl.run_min),
      .run_max_i   (work_q.tl.run_max),
      .slip_level_i(work_q.tl.loss_phase_level),
      .lock_level_i(work_q.tl.phase_lock_level),
      .sync_i      (word_sync),
      .frame_lost_i(word_lost),
      .meas_o      (meas)
  );

  sw_tl_lock_fsm u_lock_fsm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(soft_rst_i),
      .restart_i(restart),
      .word_i(meas.valid),
      .reacquire_req_i(reacquire_req_q),
      .hold_req_i(meas.hold_req),
      .quiet_i(meas.short_runs == '0 && meas.long_runs == '0 &&
               meas.slow_slips == '0 && meas.fast_slips == '0),
      .transitions_i(meas.transitions),
      .poor_errors_i(meas.poor_errors),
      .violations_i({1'b0, meas.short_runs} + {1'b0, meas.long_runs}),
      .slow_slips_i(meas.slow_slips),
      .fast_slips_i(meas.fast_slips),
      .frame_lost_i(meas.frame_lost),
      .fd2_apply_i(fd2_apply),
      .fd2_launch_i(fd2_launch),
      .loss_commit_i(loss_pending),
      .timeout_commit_i(timeout_pending),
      .freq_lock_words_i(work_q.tl.freq_lock_words),
      .phase_lock_words_i(work_q.tl.phase_lock_words),
      .loss_viol_limit_i(work_q.tl.loss_viol_limit),
      .loss_window_i(work_q.tl.loss_window),
      .hold_limit_i(work_q.tl.hold_limit),
      .acq_timeout_i(work_q.tl.acq_timeout),
      .state_o(state),
      .state_next_o(state_next),
      .held_o(held),
      .hold_entry_o(hold_entry),
      .lock_acquired_o(lock_acquired_o),
      .lock_lost_o(lock_lost_o),
      .hold_expired_o(hold_expired_o),
      .reacquire_o(reacquire),
      .lost_o(lost),
      .acq_restart_o(acq_restart_o),
      .counted_o(counted),
      .timeout_verdict_o(timeout_verdict),
      .flush_o(verdict_flush)
  );

  // The switch word restarts the loop, so the queue empties with it
  sw_tl_verdict_queue #(
      .VERDICT_WORDS (VERDICT_WORDS),
      .VERDICT_CLOCKS(VERDICT_CLOCKS)
  ) u_verdicts (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (soft_rst_i),
      .flush_i          (verdict_flush || restart),
      .word_valid_i     (seen_q),
      .word_index_i     (seen_index_q),
      .counted_i        (counted),
      .violations_i     ({1'b0, meas.short_runs} + {1'b0, meas.long_runs}),
      .big_errors_i     (meas.big_errors),
      .transitions_i    (meas.transitions),
      .timeout_i        (timeout_verdict),
      .loss_viol_limit_i(work_q.tl.loss_viol_limit),
      .loss_window_i    (work_q.tl.loss_window),
      .mark_valid_i     (mark_valid_i),
      .mark_index_i     (mark_index_i),
      .defect_mark_i    (defect_mark_i),
      .take_i           (meas.valid),
      .loss_pending_o   (loss_pending),
      .timeout_pending_o(timeout_pending)
  );

  sw_tl_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (soft_rst_i),
      .restart_i   (restart),
      .meas_i      (meas),
      .state_i     (state),
      .state_next_i(state_next),
      .held_i      (held),
      .hold_entry_i(hold_entry),
      .reacquire_i (reacquire),
      .work_i      (work_q),
      .fd2_apply_o (fd2_apply),
      .fd2_launch_o(fd2_launch),
      .nco_ctrl_o  (nco_ctrl_o)
  );

  // Error of every word with exactly one transition, for the jitter estimate. A single
  // error always fits the monitor's width, unlike the sum of four.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_err_q <= '0;
    end else if (soft_rst_i) begin
      phase_err_q <= '0;
    end else begin
      phase_err_q.valid <= meas.valid && !meas.held && meas.transitions == CNT3_W'(1);
      phase_err_q.error <= PHASE_ERR_W'(meas.error_sum);
    end
  end

  // Residuals of every word, ignored ones included, with the state that processes them
  always_comb begin
    residual_d.valid = seen_q;
    residual_d.index = seen_index_q;
    residual_d.lock_state = state;
    residual_d.phase_sum = PHASE_SUM_W'(meas.error_sum);
    residual_d.phase_count = meas.transitions;
    residual_d.violations = meas.short_runs + meas.long_runs;
    residual_d.lost = lost;
    residual_d.offset = meas.offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      seen_index_q <= '0;
      residual_q <= '0;
    end else if (soft_rst_i) begin
      seen_q <= 1'b0;
      seen_index_q <= '0;
      residual_q <= '0;
    end else begin
      seen_q <= decision_i.valid;
      seen_index_q <= decision_i.index;
      residual_q <= residual_d;
    end
  end

  // Word kinds. The line is timed like the verdict queue but emptied only by the resets,
  // because the words already in flight keep their kinds through a restart or a switch.
  assign kind_in = '{index: seen_index_q, kind: state_next};

  sw_word_delay #(
      .WORDS (VERDICT_WORDS),
      .CLOCKS(VERDICT_CLOCKS),
      .WIDTH ($bits(kind_entry_t))
  ) u_kinds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (seen_q),
      .in_data_i  (kind_in),
      .out_valid_o(kind_valid),
      .out_data_o (kind_out)
  );

  assign word_kind_valid_o = kind_valid;
  assign word_kind_o = kind_out.kind;

  assign residual_o = residual_q;
  assign phase_err_o = phase_err_q;
  assign lock_state_o = state;
  assign freq_o = nco_ctrl_o.freq;

  `SW_ASSERT(HeldMatchesInput_A, !meas.valid || (held == meas.held))
  `SW_ASSERT(OnePendingSync_A, !(pending_sync_q.valid && sync_i.valid))
  `SW_ASSERT(
      PhaseErrorFits_A,
      !(meas.valid && meas.transitions == CNT3_W'(1)) || (meas.error_sum >= -(ESUM_W'(1) <<< (PHASE_ERR_W - 1)) && meas.error_sum < (ESUM_W'(1) <<< (PHASE_ERR_W - 1))))
  `SW_ASSERT(MeasuredWordSeen_A, !meas.valid || seen_q)
  `SW_ASSERT(RequestWithWord_A, !reacquire_req_q || meas.valid)
  `SW_ASSERT(ResidualFits_A, !meas.valid || (meas.short_runs + meas.long_runs) <= CNT3_W'(LANES))
  `SW_ASSERT_KNOWN(ResidualValidKnown_A, residual_o.valid)
  `SW_ASSERT_KNOWN(LockStateKnown_A, lock_state_o)
  `SW_ASSERT_KNOWN(KindValidKnown_A, word_kind_valid_o)
  // The mark inputs carry the framer input word, so a kind must leave with its own word
  `SW_ASSERT(KindWithItsWord_A,
             !word_kind_valid_o || soft_rst_i || (mark_valid_i && kind_out.index == mark_index_i))
  `SW_ASSERT_KNOWN(NcoValidKnown_A, nco_ctrl_o.freq_valid)

endmodule
