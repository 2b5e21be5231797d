// Asymmetry unit and limit equalizer.
// A baseline driven by the running digital sum and the zero-crossing values of the
// corrected decisions is subtracted from every sample of the bit word. The corrected word
// goes to the adaptive equalizer, and a copy through the limit equalizer, or its bypass,
// to the threshold detector. Both leave 1 word plus 2 clocks after the bit word, in step.
// The decision word is registered at the input and steps the baseline one clock later.
// A re-init request restarts the baseline from the defect detector's envelope mid-point,
// averaged over about 64 words, at the first bit word at or past the request's index.

`include "sw_assert.svh"

module sw_asym
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the asymmetry fields and load strobes are used
    input  mode_ctrl_t     mode_ctrl_i,
    input  mode_cfg_t      cfg_active_i,
    input  mode_cfg_t      cfg_pending_i,
    input  adapt_ctrl_t    adapt_ctrl_i,
    input  defect_state_t  defect_i,
    input  lock_state_e    lock_state_i,
    input  decision_word_t decision_i,
    input  adapt_reinit_t  reinit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sample_t        envelope_mid_i,
    input  bit_word_t      bit_word_i,
    output bit_word_t      corrected_o,
    output bit_word_t      limited_o,
    output sample_t        baseline_o
);

  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));

  logic in_valid;
  asym_mode_t working_q;
  asym_mode_t active_mode;
  asym_mode_t pending_mode;
  limit_mode_t limit_mode;
  /* verilator lint_off UNUSEDSIGNAL */  // the fraction bits stay inside the loop
  base_acc_t acc;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_t loop_baseline;
  logic reinit_apply;
  logic restart;
  bit_word_t corrected_word;
  loop_word_t loop_word_q;
  logic signed [MID_SUM_W-1:0] mid_keep_q, mid_keep_d;
  logic signed [MID_SUM_W-1:0] mid_sum;
  sample_t mid_average;

  assign in_valid = bit_word_i.valid && !soft_rst_i;

  // Averaged envelope mid-point, the word's own mid-point included. The register keeps the
  // sum less its decay, so the arriving mid-point passes one adder on its way to the restart
  // correction.
  assign mid_sum = mid_keep_q + MID_SUM_W'(envelope_mid_i);
  assign mid_keep_d = mid_sum - (mid_sum >>> MID_AVERAGE_SHIFT);
  /* verilator lint_off WIDTHTRUNC */  // the average of a sample fits a sample
  assign mid_average = sample_t'(mid_sum >>> MID_AVERAGE_SHIFT);
  /* verilator lint_on WIDTHTRUNC */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_keep_q <= '0;
    end else if (soft_rst_i) begin
      mid_keep_q <= '0;
    end else if (in_valid) begin
      mid_keep_q <= mid_keep_d;
    end
  end

  // Decision word register, for timing. The freeze and the lock state of the word's own
  // clock travel with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_word_q <= '0;
    end else if (soft_rst_i) begin
      loop_word_q <= '0;
    end else begin
      loop_word_q.valid <= decision_i.valid;
      loop_word_q.index <= decision_i.index;
      loop_word_q.bits <= decision_i.bits;
      loop_word_q.crossing <= decision_i.crossing;
      loop_word_q.freeze <= adapt_ctrl_i.baseline || defect_i.freeze;
      loop_word_q.lock_state <= lock_state_i;
    end
  end

  // Working copy
  /* verilator lint_off UNUSEDSIGNAL */  // a unit reads only its own fields
  function automatic asym_mode_t to_mode(mode_cfg_t cfg);
    asym_mode_t mode;
    mode.baseline_shift = cfg.asym.baseline_shift;
    mode.cross_shift = cfg.asym.cross_shift;
    mode.acq_shift = cfg.asym.acq_shift;
    mode.acq_words = cfg.asym.acq_words;
    mode.limit_level = cfg.asym.limit_level;
    mode.boost = cfg.asym.boost;
    mode.bypass = cfg.detect.limit_eq_bypass;
    return mode;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign active_mode  = to_mode(cfg_active_i);
  assign pending_mode = to_mode(cfg_pending_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      working_q <= '0;
    end else if (soft_rst_i) begin
      working_q <= '0;
    end else if (mode_ctrl_i.load_active) begin
      working_q <= active_mode;
    end else if (mode_ctrl_i.switch_now) begin
      working_q <= pending_mode;
    end else if (in_valid && bit_word_i.tag.active) begin
      working_q <= pending_mode;
    end
  end

  // The tagged word uses the new fields as a whole
  always_comb begin
    if (bit_word_i.tag.active) begin
      limit_mode.limit_level   = pending_mode.limit_level;
      limit_mode.filter.boost  = pending_mode.boost;
      limit_mode.filter.bypass = pending_mode.bypass;
    end else begin
      limit_mode.limit_level   = working_q.limit_level;
      limit_mode.filter.boost  = working_q.boost;
      limit_mode.filter.bypass = working_q.bypass;
    end
  end

  // Baseline re-init request
  sw_asym_reinit u_reinit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .clear_i   (mode_ctrl_i.switch_now),
      .advance_i (in_valid),
      .index_i   (bit_word_i.index),
      .request_i (reinit_i),
      .apply_o   (reinit_apply)
  );

  // Baseline loop
  sw_asym_baseline u_baseline (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .shift_i         (working_q.baseline_shift),
      .cross_shift_i   (working_q.cross_shift),
      .acq_shift_i     (working_q.acq_shift),
      .acq_words_i     (working_q.acq_words),
      .lock_state_i    (loop_word_q.lock_state),
      .freeze_i        (loop_word_q.freeze),
      .restart_i       (reinit_apply),
      .restart_value_i (mid_average),
      .restart_index_i (bit_word_i.index),
      .decision_valid_i(loop_word_q.valid),
      .decision_index_i(loop_word_q.index),
      .bits_i          (loop_word_q.bits),
      .crossing_i      (loop_word_q.crossing),
      .restart_o       (restart),
      .acc_o           (acc)
  );

  // The restart word is corrected with the value it loads
  assign loop_baseline = acc[ACC_W-1:BASE_FRAC];
  assign baseline_o = restart ? mid_average : loop_baseline;

  function automatic sample_t remove_baseline(sample_t sample, sample_t baseline);
    logic signed [DIFF_W-1:0] difference;
    difference = DIFF_W'(sample) - DIFF_W'(baseline);
    if (difference > DIFF_W'(SAMPLE_MAX)) return sample_t'(SAMPLE_MAX);
    if (difference < DIFF_W'(SAMPLE_MIN)) return sample_t'(SAMPLE_MIN);
    return difference[SAMPLE_W-1:0];
  endfunction

  // Baseline removal. Both baselines are subtracted and the restart selects afterwards,
  // which keeps the index compare of the re-init out of the subtraction.
  always_comb begin
    corrected_word = bit_word_i;
    for (int lane = 0; lane < LANES; lane++) begin
      if (restart) begin
        corrected_word.sample[lane] = remove_baseline(bit_word_i.sample[lane], mid_average);
      end else begin
        corrected_word.sample[lane] = remove_baseline(bit_word_i.sample[lane], loop_baseline);
      end
    end
  end

  // Limit equalizer and word alignment
  sw_asym_limit u_limit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (in_valid),
      .word_i     (corrected_word),
      .mode_i     (limit_mode),
      .corrected_o(corrected_o),
      .limited_o  (limited_o)
  );

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(
      loop_off_no_baseline, working_q.baseline_shift != '0 || working_q.cross_shift != '0 || $past
      (working_q.baseline_shift) != '0 || $past(working_q.cross_shift) != '0 || baseline_o == '0)
  `SW_ASSERT(restart_only_on_word, !restart || in_valid)
  `SW_ASSERT(loop_word_follows, !$past(rst_ni) || $past(soft_rst_i) || (loop_word_q.valid == $past
             (decision_i.valid) && loop_word_q.index == $past(decision_i.index)))
  `SW_ASSERT_KNOWN(corrected_valid_known, corrected_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
