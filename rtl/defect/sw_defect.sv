// Defect detector.
// Envelope followers on the bit word decide per word whether the disc signal has dropped
// out or turned bright. Each run of such words is reported as a defect, freezes every
// adaptive loop until its post-guard has passed, and erases its bits and both guards at
// the framer input.

`include "sw_assert.svh"

module sw_defect
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the defect fields and load strobes are used
    input  mode_ctrl_t    mode_ctrl_i,
    input  mode_cfg_t     cfg_active_i,
    input  mode_cfg_t     cfg_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bit_word_t     bit_word_i,
    input  detect_word_t  detect_i,
    output defect_state_t defect_o,
    output detect_word_t  detect_o,
    output sample_t       envelope_mid_o,
    output logic          defect_mark_o
);

  logic in_valid;
  defect_mode_t working_q;
  defect_mode_t active_mode;
  defect_mode_t pending_mode;
  defect_mode_t word_mode;
  defect_cond_t cond;

  assign in_valid = bit_word_i.valid && !soft_rst_i;

  // Working copy, pre-guard clamped to the mark line
  function automatic defect_mode_t to_mode(defect_cfg_t cfg);
    defect_mode_t mode;
    mode.attack_shift = cfg.attack_shift;
    mode.decay_shift = cfg.decay_shift;
    mode.dropout_level = cfg.dropout_level;
    mode.bright_level = sample_t'(cfg.bright_level);
    mode.pre_guard = (cfg.pre_guard > 8'(PRE_GUARD_MAX)) ? PRE_GUARD_W'(PRE_GUARD_MAX) :
        PRE_GUARD_W'(cfg.pre_guard);
    mode.post_guard = cfg.post_guard;
    mode.dropout_hyst = cfg.dropout_hyst;
    mode.bright_hyst = cfg.bright_hyst;
    return mode;
  endfunction

  assign active_mode  = to_mode(cfg_active_i.defect);
  assign pending_mode = to_mode(cfg_pending_i.defect);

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
  assign word_mode = bit_word_i.tag.active ? pending_mode : working_q;

  sw_defect_env u_env (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .in_valid_i(in_valid),
      .bit_word_i(bit_word_i),
      .mode_i    (word_mode),
      .cond_o    (cond),
      .mid_o     (envelope_mid_o)
  );

  sw_defect_mark u_mark (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .cond_i    (cond),
      .detect_i  (detect_i),
      .defect_o  (defect_o),
      .detect_o  (detect_o),
      .defect_mark_o(defect_mark_o)
  );

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(pre_guard_clamped, working_q.pre_guard <= PRE_GUARD_W'(PRE_GUARD_MAX))
  `SW_ASSERT_KNOWN(start_known, defect_o.start)
  /* verilator lint_on SYNCASYNCNET */

endmodule
