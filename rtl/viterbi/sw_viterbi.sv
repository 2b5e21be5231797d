// Adaptive six-state Viterbi detector for PR(a,b,a) and PR(a,b,b,a).
// Each equalized word is one merged trellis step of four bits: branch metrics, four-step
// sums and the add-compare-select run in word-gated stages, and the decided word is read
// from the best state's 48-bit survivor exactly VIT_LAT_WORDS words plus VIT_LAT_CLOCKS
// clocks after its input. The ten levels adapt from the decided branches and reload from
// the mode entry at every load, exactly at bit B on a frame-boundary switch, and return to
// the loaded values on a re-init request.

`include "sw_assert.svh"

module sw_viterbi
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only some mode and word fields are used
    input  mode_ctrl_t                                        mode_ctrl_i,
    input  mode_cfg_t                                         cfg_active_i,
    input  mode_cfg_t                                         cfg_pending_i,
    input  adapt_ctrl_t                                       adapt_ctrl_i,
    input  defect_state_t                                     defect_i,
    input  adapt_reinit_t                                     reinit_i,
    input  bit_word_t                                         eq_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output detect_word_t                                      detect_o,
    output vit_margin_t                                       margin_o,
    output detector_error_t                                   error_o,
    output logic signed     [VIT_LEVELS-1:0][VIT_LEVEL_W-1:0] levels_o
);

  logic advance;
  logic command_load;
  logic reload;
  level_table_t active_levels;
  level_table_t pending_levels;
  level_table_t switch_levels_q;
  level_table_t reload_levels;
  logic [THRESHOLD_W-1:0] reload_threshold;
  level_table_t levels;
  level_table_t home_levels;
  logic reinit_due;
  logic reinit_word;
  logic reinit_drop_q;
  detector_error_t level_error;

  logic switch_waiting_q;
  logic switch_second_q;
  logic [LANE_W-1:0] switch_lane_q;
  logic switch_due;
  logic switch_word;
  sample_t [STEPS-1:0] step_sample;
  logic [STEPS-1:0] step_initial;
  logic [STEPS-1:0] step_home;
  logic [STEPS-1:0] step_ok;

  logic [META_WORDS-1:0] meta_valid_q;
  vit_meta_t [META_WORDS-1:0] meta_data_q;
  vit_meta_t meta_in;

  logic branch_valid;
  logic [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] branch_metric;
  logic merge_valid;
  logic [STATES-1:0][STATES-1:0][BM_W+1:0] merged_sum;
  logic [STATES-1:0][STATES-1:0] merged_free_bit;
  logic [STATES-1:0][STATES-1:0][VIT_MARGIN_W-1:0] merged_gap;
  logic acs_updated;
  logic [STATES-1:0][PM_W-1:0] path_metric;
  logic [STATES-1:0][PM_W-1:0] runner_metric;
  logic [STATES-1:0][VIT_MARGIN_W-1:0] winner_gap;
  lane_mask_t [STATES-1:0][SURV_WORDS-1:0] survivor;
  lane_mask_t decided;

  assign advance = eq_word_i.valid && !soft_rst_i;

  // Table loads: load_active over switch_now over a frame-boundary switch
  assign command_load = !soft_rst_i && (mode_ctrl_i.load_active || mode_ctrl_i.switch_now);
  assign switch_word = advance && switch_due;
  assign reload = command_load || switch_word;

  // Initial levels of the loaded entry
  assign active_levels = initial_levels(
      cfg_active_i.detect.target, cfg_active_i.detect.level_a, cfg_active_i.detect.level_b
  );
  assign pending_levels = initial_levels(
      cfg_pending_i.detect.target, cfg_pending_i.detect.level_a, cfg_pending_i.detect.level_b
  );

  // The switch word's metrics take the pending levels from a register, off the entry's
  // path. The pending entry cannot be written while a switch is armed, so the copy is
  // current long before the switch word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_levels_q <= '0;
    end else begin
      switch_levels_q <= pending_levels;
    end
  end

  assign reload_levels = mode_ctrl_i.load_active ? active_levels : pending_levels;
  assign reload_threshold = mode_ctrl_i.load_active ? cfg_active_i.vit.threshold :
      cfg_pending_i.vit.threshold;

  // The sample of bit B is five bits behind the tag, in the next word or the one after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_waiting_q <= 1'b0;
      switch_second_q <= 1'b0;
      switch_lane_q <= '0;
    end else if (soft_rst_i || command_load) begin
      switch_waiting_q <= 1'b0;
      switch_second_q <= 1'b0;
      switch_lane_q <= '0;
    end else if (advance) begin
      if (eq_word_i.tag.active) begin
        switch_waiting_q <= 1'b1;
        switch_second_q <= (eq_word_i.tag.lane == LANE_W'(LANES - 1));
        switch_lane_q <= eq_word_i.tag.lane + 1'b1;
      end else if (switch_second_q) begin
        switch_second_q <= 1'b0;
      end else begin
        switch_waiting_q <= 1'b0;
      end
    end
  end

  // Level re-init request
  sw_vit_reinit u_reinit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .clear_i   (mode_ctrl_i.switch_now),
      .advance_i (advance),
      .index_i   (eq_word_i.index),
      .request_i (reinit_i),
      .due_o     (reinit_due)
  );

  assign reinit_word = advance && reinit_due && !reload;

  // Steps and the lanes that meet the new table. The lane choice reads only registers,
  // so the input valid and the soft reset stay off the branch-metric path.
  assign switch_due  = switch_waiting_q && !switch_second_q;

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      automatic logic after_switch = switch_due && (LANE_W'(step) >= switch_lane_q);
      step_sample[step] = eq_word_i.sample[step];
      step_initial[step] = after_switch;
      step_home[step] = reinit_due;
      step_ok[step] = !command_load && (!switch_due || after_switch);
    end
  end

  // Index, defect flags and tag of each word, up to the read-out
  always_comb begin
    meta_in.index  = eq_word_i.index;
    meta_in.defect = eq_word_i.defect;
    meta_in.tag    = eq_word_i.tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else if (soft_rst_i) begin
      meta_valid_q <= '0;
    end else if (advance) begin
      meta_valid_q <= {meta_valid_q[META_WORDS-2:0], 1'b1};
    end
  end

  // Slot data is read only with its valid
  always_ff @(posedge clk_i) begin
    if (advance) begin
      meta_data_q <= {meta_data_q[META_WORDS-2:0], meta_in};
    end
  end

  // Branch metrics
  sw_vit_branch u_branch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .advance_i       (advance),
      .sample_i        (step_sample),
      .use_initial_i   (step_initial),
      .use_home_i      (step_home),
      .levels_i        (levels),
      .initial_levels_i(switch_levels_q),
      .home_levels_i   (home_levels),
      .valid_o         (branch_valid),
      .metric_o        (branch_metric)
  );

  // Four-step metrics
  sw_vit_merge u_merge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .advance_i (advance),
      .valid_i   (branch_valid),
      .metric_i  (branch_metric),
      .valid_o   (merge_valid),
      .sum_o     (merged_sum),
      .free_bit_o(merged_free_bit),
      .gap_o     (merged_gap)
  );

  // Add, compare, select
  sw_vit_acs u_acs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .advance_i (advance),
      .valid_i   (merge_valid),
      .sum_i     (merged_sum),
      .free_bit_i(merged_free_bit),
      .gap_i     (merged_gap),
      .updated_o (acs_updated),
      .metric_o  (path_metric),
      .runner_o  (runner_metric),
      .gap_o     (winner_gap),
      .survivor_o(survivor)
  );

  // Decisions and margin
  sw_vit_readout u_readout (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .soft_rst_i  (soft_rst_i),
      .updated_i   (acs_updated),
      .metric_i    (path_metric),
      .runner_i    (runner_metric),
      .gap_i       (winner_gap),
      .survivor_i  (survivor),
      .meta_valid_i(meta_valid_q[META_WORDS-1]),
      .meta_i      (meta_data_q[META_WORDS-1]),
      .decided_o   (decided),
      .detect_o    (detect_o),
      .margin_o    (margin_o)
  );

  // Levels
  sw_vit_levels u_levels (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .soft_rst_i        (soft_rst_i),
      .advance_i         (advance),
      .reload_i          (reload),
      .reload_levels_i   (reload_levels),
      .reload_threshold_i(reload_threshold),
      .reinit_i          (reinit_word),
      .freeze_i          (adapt_ctrl_i.levels || defect_i.freeze),
      .sample_i          (step_sample),
      .sample_ok_i       (step_ok),
      .decided_valid_i   (meta_valid_q[META_WORDS-1]),
      .decided_i         (decided),
      .decided_index_i   (meta_data_q[META_WORDS-1].index),
      .levels_o          (levels),
      .home_o            (home_levels),
      .error_o           (level_error)
  );

  // A re-init drops the samples of its own clock, also when a command load shares the clock,
  // but a load alone drops only those of later clocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reinit_drop_q <= 1'b0;
    end else begin
      reinit_drop_q <= advance && reinit_due;
    end
  end

  assign error_o = '{
          valid: level_error.valid,
          index: level_error.index,
          error: level_error.error,
          used: reinit_drop_q ? '0 : level_error.used
      };

  assign levels_o = levels;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(detect_valid_known, detect_o.valid)
  `SW_ASSERT_KNOWN(margin_valid_known, margin_o.valid)
  `SW_ASSERT(output_only_after_update, detect_o.valid |-> $past(acs_updated))
  `SW_ASSERT(acs_runs_once_full, meta_valid_q[META_WORDS-1] |-> merge_valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
