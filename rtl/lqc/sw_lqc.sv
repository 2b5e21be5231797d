// Lock-quality check: windowed residuals of the loops decide which bits may leave unflagged.
// The timing residual and the equalizer's LMS error are delayed by word order onto the
// framer-input timeline, and a lane counts when its error is used and its bit is not erased
// at the framer input. Windows of W words are judged against the limits, a settle count
// keeps bits erased after every restart, and failures and losses of lock send index-exact
// re-inits to the adaptive loops.

`include "sw_assert.svh"

module sw_lqc
  import sw_pkg::*;
  import sw_lqc_pkg::*;
#(
    parameter int RESIDUAL_WORDS    = 12,
    parameter int RESIDUAL_CLOCKS   = 3,
    parameter int ADEQ_ERROR_WORDS  = 12,
    parameter int ADEQ_ERROR_CLOCKS = 2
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
    /* verilator lint_on UNUSEDSIGNAL */
    input  timing_residual_t residual_i,
    input  detector_error_t  adeq_error_i,
    output quality_verdict_t verdict_o,
    output adapt_reinit_t    reinit_o,
    output logic             quality_fail_o,
    output logic             quality_reinit_o,
    output logic             quality_ok_o
);

  typedef struct packed {
    logic restart;
    timing_residual_t residual;
  } marked_residual_t;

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

  marked_residual_t residual_in, residual;
  logic residual_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // valid travels beside the data
  detector_error_t adeq_error;
  /* verilator lint_on UNUSEDSIGNAL */
  logic adeq_started_q;
  logic adeq_in_valid;
  logic adeq_valid;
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
    end else if (soft_rst_i) begin
      switch_pipe_q <= '0;
      switch_pending_q <= 1'b0;
      staged_q <= RESET_WORK;
    end else begin
      switch_pipe_q <= {switch_pipe_q[0], mode_ctrl_i.switch_now};
      switch_pending_q <= (switch_pending_q || switch_pipe_q[1]) && !residual_i.valid;
      if (mode_ctrl_i.switch_now) staged_q <= work_from(cfg_pending_i);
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

  // Alignment onto the framer-input timeline
  assign residual_in.restart = switch_word;
  assign residual_in.residual = residual_i;

  sw_lqc_align #(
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

  sw_lqc_align #(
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

  assign word = detect_i.valid && !soft_rst_i;
  assign active_work = work_from(cfg_active_i);

  // Working copy: load_active over the switch word over the tag
  always_comb begin
    word_work = work_q;
    if (residual.restart) begin
      word_work = staged_q;
    end else if (detect_i.tag.active) begin
      word_work = work_from(cfg_pending_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= RESET_WORK;
    end else if (soft_rst_i) begin
      work_q <= RESET_WORK;
    end else if (mode_ctrl_i.load_active) begin
      work_q <= active_work;
    end else if (word) begin
      work_q <= word_work;
    end
  end

  // Used lanes
  always_comb begin
    lane_word = '0;
    lane_word.valid = word;
    lane_word.restart = residual.restart;
    lane_word.index = detect_i.index;
    lane_word.lock_state = residual.residual.lock_state;
    lane_word.lost = residual.residual.lost;
    lane_word.phase_sum = residual.residual.phase_sum;
    lane_word.phase_count = residual.residual.phase_count;
    lane_word.violations = residual.residual.violations;
    lane_word.cfg = word_work;
    lane_word.error = adeq_error.error;
    lane_word.used = {LANES{adeq_valid}} & adeq_error.used & ~detect_i.erase;
  end

  sw_lqc_window u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .word_i    (lane_word),
      .sums_o    (sums)
  );

  sw_lqc_judge u_judge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .load_i          (mode_ctrl_i.load_active),
      .load_settle_i   (active_work.settle_windows),
      .sums_i          (sums),
      .verdict_o       (verdict_o),
      .reinit_o        (reinit_o),
      .quality_fail_o  (quality_fail_o),
      .quality_reinit_o(quality_reinit_o),
      .quality_ok_o    (quality_ok_o)
  );

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(ResidualMeetsWord_A,
             !word || (residual_valid && residual.residual.index == detect_i.index))
  `SW_ASSERT(WordMeetsResidual_A, !(residual_valid && !soft_rst_i) || detect_i.valid)
  `SW_ASSERT(AdeqErrorMeetsWord_A,
             !(adeq_valid && !soft_rst_i) || (detect_i.valid && adeq_error.index == detect_i.index))
  `SW_ASSERT_KNOWN(VerdictValidKnown_A, verdict_o.valid)
  `SW_ASSERT_KNOWN(ReinitValidKnown_A, reinit_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
