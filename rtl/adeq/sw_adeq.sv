// Adaptive equalizer: 11-tap four-lane FIR with power-of-two LMS, 0 words plus 4 clocks.
// The error of each output word is its distance from a reference built from the corrected
// threshold decisions and the mode's target, quantized to a signed power of two. The
// update reaches the taps 8 words later, with leak towards the initial taps, freeze and
// saturation. Every load of the working copy, and every taps re-init from the lock-quality
// check at its bit index, resets the taps and restarts adaptation.

`include "sw_assert.svh"

module sw_adeq
  import sw_pkg::*;
  import sw_adeq_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the equalizer fields and load strobes are used
    input  mode_ctrl_t                                  mode_ctrl_i,
    input  mode_cfg_t                                   cfg_active_i,
    input  mode_cfg_t                                   cfg_pending_i,
    input  adapt_ctrl_t                                 adapt_ctrl_i,
    input  defect_state_t                               defect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bit_word_t                                   bit_word_i,
    input  decision_word_t                              decision_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the baseline and level flags belong to other loops
    input  adapt_reinit_t                               reinit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bit_word_t                                   eq_word_o,
    output detector_error_t                             error_o,
    output logic signed     [EQ_TAPS-1:0][EQ_TAP_W-1:0] tap_o
);

  logic in_valid;
  logic tag_load;
  logic command_load;
  logic load;
  logic freeze;
  eq_mode_t active_mode;
  eq_mode_t pending_mode;
  eq_mode_t load_mode;
  eq_mode_t working_q;
  logic reinit_taps_q;
  bit_index_t reinit_index_q;
  bit_index_t reinit_distance;
  logic reinit_apply;
  logic restart;
  tap_init_t [EQ_TAPS-1:0] restart_init;
  logic [1:0] new_words_q;
  logic adapt;
  tap_t [EQ_TAPS-1:0] tap;
  fir_coef_t [EQ_TAPS-1:0] coef;
  sample_t [3:0][LANES-1:0] grad_words;
  bit_word_t eq_word;
  logic eq_adapt;
  logic push;
  word_error_t push_error;

  assign in_valid = bit_word_i.valid && !soft_rst_i;
  assign tag_load = in_valid && bit_word_i.tag.active;
  assign command_load = mode_ctrl_i.load_active || mode_ctrl_i.switch_now;
  assign load = command_load || tag_load;
  assign freeze = adapt_ctrl_i.taps || defect_i.freeze;

  // Working copy
  /* verilator lint_off UNUSEDSIGNAL */  // the function reads the equalizer fields only
  function automatic eq_mode_t eq_fields(mode_cfg_t cfg);
    eq_mode_t mode;
    mode.mu_shift = cfg.eq.mu_shift;
    mode.leak_shift = cfg.eq.leak_shift;
    mode.tap_init = cfg.eq.tap_init;
    mode.target = cfg.detect.target;
    mode.level_a = cfg.detect.level_a;
    mode.level_b = cfg.detect.level_b;
    return mode;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign active_mode  = eq_fields(cfg_active_i);
  assign pending_mode = eq_fields(cfg_pending_i);
  assign load_mode    = mode_ctrl_i.load_active ? active_mode : pending_mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      working_q <= '0;
    end else if (soft_rst_i) begin
      working_q <= '0;
    end else if (load) begin
      working_q <= load_mode;
    end
  end

  // Taps re-init, pending until the first accepted word at or after its index
  assign reinit_distance = bit_word_i.index - reinit_index_q;
  assign reinit_apply = in_valid && reinit_taps_q && !reinit_distance[INDEX_W-1] && !command_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reinit_taps_q  <= 1'b0;
      reinit_index_q <= '0;
    end else if (soft_rst_i || mode_ctrl_i.switch_now) begin
      reinit_taps_q  <= 1'b0;
      reinit_index_q <= '0;
    end else if (reinit_i.valid) begin
      reinit_taps_q  <= (reinit_taps_q && !reinit_apply) || reinit_i.taps;
      reinit_index_q <= reinit_i.index;
    end else if (reinit_apply) begin
      reinit_taps_q <= 1'b0;
    end
  end

  assign restart = load || reinit_apply;
  assign restart_init = load ? load_mode.tap_init : working_q.tap_init;

  // Words of the new copy, saturating at ADAPT_START
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_words_q <= '0;
    end else if (soft_rst_i || command_load) begin
      new_words_q <= '0;
    end else if (tag_load || reinit_apply) begin
      new_words_q <= 2'd1;
    end else if (in_valid && new_words_q != 2'(ADAPT_START)) begin
      new_words_q <= new_words_q + 1'b1;
    end
  end

  assign adapt = !restart && new_words_q == 2'(ADAPT_START);

  // A tagged word is filtered with the pending entry's initial taps, a re-init word with the
  // working copy's
  always_comb begin
    for (int k = 0; k < EQ_TAPS; k++) begin
      if (bit_word_i.tag.active) begin
        coef[k] = fir_coef_t'(pending_mode.tap_init[k]) <<< (INIT_SHIFT - COEF_SHIFT);
      end else if (reinit_apply) begin
        coef[k] = fir_coef_t'(working_q.tap_init[k]) <<< (INIT_SHIFT - COEF_SHIFT);
      end else begin
        coef[k] = tap[k][EQ_TAP_W-1:COEF_SHIFT];
      end
    end
  end

  sw_adeq_fir u_fir (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_rst_i  (soft_rst_i),
      .in_valid_i  (in_valid),
      .bit_word_i  (bit_word_i),
      .adapt_i     (adapt),
      .clear_i     (restart),
      .coef_i      (coef),
      .grad_words_o(grad_words),
      .eq_word_o   (eq_word),
      .adapt_o     (eq_adapt)
  );

  assign eq_word_o = eq_word;

  sw_adeq_error u_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .eq_word_i (eq_word),
      .adapt_i   (eq_adapt),
      .decision_i(decision_i),
      .clear_i   (restart),
      .target_i  (working_q.target),
      .level_a_i (working_q.level_a),
      .level_b_i (working_q.level_b),
      .push_o    (push),
      .error_o   (push_error),
      .export_o  (error_o)
  );

  sw_adeq_update u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_rst_i    (soft_rst_i),
      .in_valid_i    (in_valid),
      .push_i        (push),
      .push_error_i  (push_error),
      .restart_i     (restart),
      .restart_init_i(restart_init),
      .copy_load_i   (load),
      .freeze_i      (freeze),
      .mu_shift_i    (working_q.mu_shift),
      .leak_shift_i  (working_q.leak_shift),
      .tap_init_i    (working_q.tap_init),
      .grad_words_i  (grad_words),
      .tap_o         (tap)
  );

  assign tap_o = tap;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(eq_valid_known, eq_word_o.valid)

`ifndef SYNTHESIS
  function automatic tap_t [EQ_TAPS-1:0] initial_taps(tap_init_t [EQ_TAPS-1:0] init);
    tap_t [EQ_TAPS-1:0] taps;
    for (int k = 0; k < EQ_TAPS; k++) taps[k] = tap_t'(init[k]) <<< INIT_SHIFT;
    return taps;
  endfunction

  // Arrivals over the last four clocks, cleared by a soft reset like the pipeline
  logic [EQ_LAT_CLOCKS-1:0] arrived_q;
  tap_t [EQ_TAPS-1:0] tap_before_q;
  tap_t [EQ_TAPS-1:0] loaded_q;
  logic hold_q;
  logic loaded_valid_q;
  logic reinit_applied_q;
  bit_index_t request_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      tap_before_q <= '0;
      loaded_q <= '0;
      hold_q <= 1'b0;
      loaded_valid_q <= 1'b0;
      reinit_applied_q <= 1'b0;
      request_index_q <= '0;
    end else begin
      arrived_q <= soft_rst_i ? '0 : {arrived_q[EQ_LAT_CLOCKS-2:0], in_valid};
      tap_before_q <= tap;
      hold_q <= !soft_rst_i && !restart && (!in_valid || freeze);
      loaded_valid_q <= !soft_rst_i && load;
      reinit_applied_q <= reinit_apply;
      if (reinit_i.valid) request_index_q <= reinit_i.index;
      loaded_q <= initial_taps(load_mode.tap_init);
    end
  end

  // Output valid is the input valid exactly four clocks later
  `SW_ASSERT(latency_exact, eq_word_o.valid == arrived_q[EQ_LAT_CLOCKS-1])
  // A frozen equalizer, or one without a word, changes no tap
  `SW_ASSERT(frozen_taps_hold, hold_q |-> tap == tap_before_q)
  // Every load, the one after a soft reset included, sets the initial taps
  `SW_ASSERT(load_sets_initial_taps, loaded_valid_q |-> tap == loaded_q)

  // A re-init leaves the working copy's initial taps, and never acts before its index
  `SW_ASSERT(reinit_sets_initial_taps, reinit_applied_q |-> tap == initial_taps(working_q.tap_init))
  `SW_ASSERT(reinit_never_early, reinit_apply |-> reinit_taps_q && $signed
                                 (bit_word_i.index - request_index_q) >= 0)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
