// Lock-quality check: windowed residuals of the loops decide which bits may leave unflagged.
// Each framer-input word is judged two words after it arrives, when the Viterbi's branch
// error of its bits exists, and the timing residual and the LMS error are delayed by word
// order to meet it. The selected detector decides the residual: the branch error with the
// Viterbi, the decided bits and the LMS error with the threshold detector. Windows of W
// words are judged against the limits, and a failure after the settle time re-initializes
// its loop first and restarts acquisition once after that.

`include "sw_assert.svh"

module sw_lqc
  import sw_pkg::*;
  import sw_lqc_pkg::*;
#(
    parameter int RESIDUAL_WORDS      = 14,
    parameter int RESIDUAL_CLOCKS     = 3,
    parameter int ADEQ_ERROR_WORDS    = 14,
    parameter int ADEQ_ERROR_CLOCKS   = 2,
    parameter int BRANCH_ERROR_WORDS  = 0,
    parameter int BRANCH_ERROR_CLOCKS = 2
) (
    input  logic             clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             soft_rst_i,
    // Only the load strobes and the check's fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_ctrl_t       mode_ctrl_i,
    input  mode_cfg_t        cfg_active_i,
    input  mode_cfg_t        cfg_pending_i,
    input  detect_word_t     detect_i,
    input  logic             defect_mark_i,
    input  decision_word_t   decision_i,
    input  adapt_ctrl_t      adapt_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  timing_residual_t residual_i,
    input  detector_error_t  adeq_error_i,
    input  detector_error_t  branch_error_i,
    output quality_verdict_t verdict_o,
    output adapt_reinit_t    reinit_o,
    output logic             restart_o,
    output logic             quality_fail_o,
    output logic             quality_reinit_o,
    output logic             quality_restart_o,
    output logic             quality_ok_o
);

  typedef struct packed {
    logic restart;
    crossing_t crossing;
    timing_residual_t residual;
  } marked_residual_t;

  typedef struct packed {
    logic epoch;
    logic defect;
    detect_word_t word;
  } epoch_word_t;

  localparam int VERDICT_CLOCKS = 4;

  /* verilator lint_off UNUSEDSIGNAL */  // reads one field of the whole entry
  function automatic lqc_cfg_t work_from(input mode_cfg_t cfg);
    lqc_cfg_t work;
    work = cfg.lqc;
    work.window_shift = clamp_shift(cfg.lqc.window_shift);
    work.settle_windows = clamp_settle(cfg.lqc.settle_windows);
    return work;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Clamped even before the first load, so that no word ever sees a zero window or settle count
  localparam lqc_cfg_t RESET_WORK = '{
      window_shift: 3'(LQC_WINDOW_SHIFT_MIN),
      settle_windows: 4'(LQC_SETTLE_MIN),
      default: '0
  };

  logic [1:0] switch_pipe_q;
  logic switch_pending_q;
  logic switch_word;
  lqc_cfg_t staged_q;
  lqc_cfg_t work_q;
  lqc_cfg_t word_work;
  lqc_cfg_t active_work;
  detector_e staged_detector_q;
  detector_e detector_q;
  detector_e word_detector;

  marked_residual_t residual_in, residual;
  logic last_bit_valid_q;
  logic last_bit_q;
  crossing_t crossing;
  crossing_t [1:0] crossing_q;
  logic residual_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // valid travels beside the data
  detector_error_t adeq_error;
  detector_error_t branch_error;
  detect_word_t checked;
  epoch_word_t checked_epoch_word;
  detector_error_t source;
  /* verilator lint_on UNUSEDSIGNAL */
  logic adeq_started_q;
  logic adeq_in_valid;
  logic adeq_valid;
  logic branch_valid;
  logic checked_valid;
  epoch_word_t arriving;
  logic epoch_q;
  logic [VERDICT_CLOCKS-1:0] epoch_pipe_q;
  quality_verdict_t judge_verdict;
  logic viterbi;
  logic source_valid;
  logic word;
  lqc_word_t lane_word;
  lqc_sums_t sums;

  // Switch word
  // The residual trails its decision word by 2 clocks, so switch_now is delayed to match:
  // the decision word in the switch_now clock, or the first one after it, is marked.
  assign switch_word = residual_i.valid && (switch_pipe_q[1] || switch_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_pipe_q <= '0;
      switch_pending_q <= 1'b0;
      staged_q <= RESET_WORK;
      staged_detector_q <= DET_THRESHOLD;
    end else if (soft_rst_i) begin
      switch_pipe_q <= '0;
      switch_pending_q <= 1'b0;
      staged_q <= RESET_WORK;
      staged_detector_q <= DET_THRESHOLD;
    end else begin
      switch_pipe_q <= {switch_pipe_q[0], mode_ctrl_i.switch_now};
      switch_pending_q <= (switch_pending_q || switch_pipe_q[1]) && !residual_i.valid;
      if (mode_ctrl_i.switch_now) begin
        staged_q <= work_from(cfg_pending_i);
        staged_detector_q <= cfg_pending_i.detect.detector;
      end
    end
  end

  // The equalizer's first error word after a reset carries the index of the word before the
  // first framer-input word, so it is dropped to keep the two streams word for word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adeq_started_q <= 1'b0;
    end else if (soft_rst_i) begin
      adeq_started_q <= 1'b0;
    end else if (adeq_error_i.valid) begin
      adeq_started_q <= 1'b1;
    end
  end

  assign adeq_in_valid = adeq_error_i.valid && adeq_started_q;

  // Zero-crossing values of the decision word's transitions, as the baseline loop takes them
  always_comb begin
    crossing = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic previous;
      logic known;
      previous = (lane == 0) ? last_bit_q : decision_i.bits[lane-1];
      known = (lane == 0) ? last_bit_valid_q : 1'b1;
      if (known && decision_i.bits[lane] != previous) begin
        crossing.transition[lane] = 1'b1;
        crossing.value[lane] = decision_i.crossing[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_bit_valid_q <= 1'b0;
      last_bit_q <= 1'b0;
      crossing_q <= '0;
    end else if (soft_rst_i) begin
      last_bit_valid_q <= 1'b0;
      last_bit_q <= 1'b0;
      crossing_q <= '0;
    end else begin
      crossing_q <= {crossing_q[0], crossing};
      if (decision_i.valid) begin
        last_bit_valid_q <= 1'b1;
        last_bit_q <= decision_i.bits[LANES-1];
      end
    end
  end

  // Alignment onto the framer-input timeline. The residual leaves the timing loop two
  // clocks after its decision word, so the crossings wait two clocks to meet it.
  assign residual_in.restart  = switch_word;
  assign residual_in.crossing = crossing_q[1];
  assign residual_in.residual = residual_i;

  sw_word_delay #(
      .WORDS (RESIDUAL_WORDS),
      .CLOCKS(RESIDUAL_CLOCKS),
      .WIDTH ($bits(marked_residual_t))
  ) u_residual_align (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (residual_i.valid),
      .in_data_i  (residual_in),
      .out_valid_o(residual_valid),
      .out_data_o (residual)
  );

  sw_word_delay #(
      .WORDS (ADEQ_ERROR_WORDS),
      .CLOCKS(ADEQ_ERROR_CLOCKS),
      .WIDTH ($bits(detector_error_t))
  ) u_adeq_align (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (adeq_in_valid),
      .in_data_i  (adeq_error_i),
      .out_valid_o(adeq_valid),
      .out_data_o (adeq_error)
  );

  sw_word_delay #(
      .WORDS (BRANCH_ERROR_WORDS),
      .CLOCKS(BRANCH_ERROR_CLOCKS),
      .WIDTH ($bits(detector_error_t))
  ) u_branch_align (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (branch_error_i.valid),
      .in_data_i  (branch_error_i),
      .out_valid_o(branch_valid),
      .out_data_o (branch_error)
  );

  // The word judged in this clock arrived two framer-input words ago
  sw_word_delay #(
      .WORDS (CHECK_WORDS),
      .CLOCKS(0),
      .WIDTH ($bits(epoch_word_t))
  ) u_word_align (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (detect_i.valid),
      .in_data_i  (arriving),
      .out_valid_o(checked_valid),
      .out_data_o (checked_epoch_word)
  );

  assign checked = checked_epoch_word.word;

  // A command switch flushes the framer, so the verdict of a window that closed on a word
  // that arrived before it would cover no bit that the framer still holds. Every word
  // carries the epoch of its arrival, and such a verdict is dropped at the output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      epoch_pipe_q <= '0;
    end else if (soft_rst_i) begin
      epoch_q <= 1'b0;
      epoch_pipe_q <= '0;
    end else begin
      if (mode_ctrl_i.switch_now) epoch_q <= !epoch_q;
      epoch_pipe_q <= {epoch_pipe_q[VERDICT_CLOCKS-2:0], checked_epoch_word.epoch};
    end
  end

  assign arriving = '{epoch: epoch_q, defect: defect_mark_i, word: detect_i};

  always_comb begin
    verdict_o = judge_verdict;
    verdict_o.valid = judge_verdict.valid && epoch_pipe_q[VERDICT_CLOCKS-1] == epoch_q;
  end

  assign word = checked_valid && !soft_rst_i;
  assign active_work = work_from(cfg_active_i);

  // Working copy: load_active over the switch word over the tag
  always_comb begin
    word_work = work_q;
    word_detector = detector_q;
    if (residual.restart) begin
      word_work = staged_q;
      word_detector = staged_detector_q;
    end else if (checked.tag.active) begin
      word_work = work_from(cfg_pending_i);
      word_detector = cfg_pending_i.detect.detector;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= RESET_WORK;
      detector_q <= DET_THRESHOLD;
    end else if (soft_rst_i) begin
      work_q <= RESET_WORK;
      detector_q <= DET_THRESHOLD;
    end else if (mode_ctrl_i.load_active) begin
      work_q <= active_work;
      detector_q <= cfg_active_i.detect.detector;
    end else if (word) begin
      work_q <= word_work;
      detector_q <= word_detector;
    end
  end

  // Residual of the selected detector
  assign viterbi = word_detector == DET_VITERBI;
  assign source = viterbi ? branch_error : adeq_error;
  assign source_valid = viterbi ? branch_valid : adeq_valid;

  always_comb begin
    lane_word = '0;
    lane_word.valid = word;
    lane_word.restart = residual.restart;
    lane_word.frame_switch = checked.tag.active;
    lane_word.defect = checked_epoch_word.defect;
    lane_word.viterbi = viterbi;
    lane_word.index = checked.index;
    lane_word.lock_state = residual.residual.lock_state;
    lane_word.lost = residual.residual.lost;
    lane_word.offset = residual.residual.offset;
    lane_word.phase_sum = residual.residual.phase_sum;
    lane_word.phase_count = residual.residual.phase_count;
    lane_word.violations = residual.residual.violations;
    lane_word.cfg = word_work;
    lane_word.error = source.error;
    lane_word.used = {LANES{source_valid}} & source.used & ~checked.erase;
    if (viterbi) begin
      lane_word.mean = source.error;
      lane_word.mean_used = lane_word.used;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_word.mean[lane] = ERROR_W'(residual.crossing.value[lane]);
      end
      lane_word.mean_used = residual.crossing.transition & ~checked.erase;
    end
  end

  sw_lqc_window u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .word_i    (lane_word),
      .sums_o    (sums)
  );

  sw_lqc_judge u_judge (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_rst_i       (soft_rst_i),
      .load_i           (mode_ctrl_i.load_active),
      .load_settle_i    (active_work.settle_windows),
      .sums_i           (sums),
      .stale_i          (epoch_pipe_q[VERDICT_CLOCKS-2] != epoch_q),
      .baseline_frozen_i(adapt_ctrl_i.baseline),
      .verdict_o        (judge_verdict),
      .reinit_o         (reinit_o),
      .restart_o        (restart_o),
      .quality_fail_o   (quality_fail_o),
      .quality_reinit_o (quality_reinit_o),
      .quality_restart_o(quality_restart_o),
      .quality_ok_o     (quality_ok_o)
  );

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(ResidualMeetsWord_A,
             !word || (residual_valid && residual.residual.index == checked.index))
  `SW_ASSERT(WordMeetsResidual_A, !(residual_valid && !soft_rst_i) || checked_valid)
  `SW_ASSERT(AdeqErrorMeetsWord_A,
             !(adeq_valid && !soft_rst_i) || (checked_valid && adeq_error.index == checked.index))
  `SW_ASSERT(BranchErrorMeetsWord_A, !(word && branch_valid) || branch_error.index == checked.index)
  `SW_ASSERT(WordHasBranchError_A, !(word && viterbi) || branch_valid)
  `SW_ASSERT_KNOWN(VerdictValidKnown_A, verdict_o.valid)
  `SW_ASSERT_KNOWN(ReinitValidKnown_A, reinit_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
