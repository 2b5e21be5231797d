// Stanwood-PRML read channel top level.
// ADC words pass the front end and the interpolator, which turns them into dense words of
// samples at bit instants. The asymmetry unit removes the baseline and feeds the threshold
// detector, whose undelayed bits steer the timing loop, the baseline loop and the adaptive
// equalizer, and the adaptive Viterbi detector decides on the equalized word. The detector
// select picks one of the two per mode, the defect detector adds its erasures, and the
// framer packs the transitions into AXI4-Stream words through the output FIFO. The
// registers hold the mode tables and load every unit's
// working copy at a reset, a command switch or the tagged frame boundary.

module sw_prml_top
  import sw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ADC
    input logic                        adc_valid_i,
    input logic [LANES-1:0][ADC_W-1:0] adc_data_i,

    // AXI4-Stream master
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [AXIS_USER_W-1:0] m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  `include "sw_assert.svh"

  logic rst_n;

  mode_ctrl_t mode_ctrl;
  mode_cfg_t cfg_active;
  mode_cfg_t cfg_pending;
  logic soft_rst;

  adc_word_t adc_word;
  adc_word_t monitor_adc;
  sample_word_t sample_word;
  logic [LANE_W:0] adc_clip;
  logic fe_switch;

  nco_ctrl_t nco_ctrl;
  switch_req_t switch_req;
  logic switch_ack;
  bit_word_t bit_word;
  bit_index_t nco_index;
  logic [NCO_W-1:0] nco_period;
  logic nco_clamp;

  bit_word_t corrected_word;
  sample_t baseline;
  sample_t envelope_mid;
  bit_word_t limited_word;
  decision_word_t decision_word;
  detect_word_t threshold_word;
  logic [LANE_W:0] rll_corrections;

  bit_word_t eq_word;
  detector_error_t adeq_error;
  logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] eq_tap;
  detect_word_t viterbi_word;
  vit_margin_t vit_margin;
  logic signed [VIT_LEVELS-1:0][VIT_LEVEL_W-1:0] vit_level;
  detect_word_t selected_word;
  lane_mask_t disagree;
  logic [LANE_W:0] disagree_count;

  defect_state_t defect;
  detect_word_t framer_in;
  logic defect_mark;

  lock_state_e lock_state;
  logic word_kind_valid;
  lock_state_e word_kind;
  logic signed [FREQ_W-1:0] loop_freq;
  logic lock_acquired;
  logic lock_lost;
  logic hold_expired;
  logic acq_restart;

  sync_event_t sync_event;
  logic framed_valid;
  out_word_t framed_word;
  logic frame_locked;
  logic frame_confirmed;
  logic sync_found;
  logic sync_inserted;
  logic frame_lost;
  logic slip;
  logic switch_done;

  logic fifo_overflow;

  phase_err_t phase_err;
  logic capture_done;

  timing_residual_t timing_residual;
  quality_verdict_t quality_verdict;
  adapt_reinit_t adapt_reinit;
  logic quality_fail;
  logic quality_reinit;
  logic quality_restart;
  logic quality_ok;
  logic lqc_restart;
  detector_error_t branch_error;

  hw_events_t events;
  hw_status_t status;

  reg_req_t qmon_req;
  reg_rsp_t qmon_rsp;
  adapt_ctrl_t adapt_ctrl;

  // Reset release
  sw_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // Registers
  sw_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .events_i     (events),
      .status_i     (status),
      .mode_ctrl_o  (mode_ctrl),
      .cfg_active_o (cfg_active),
      .cfg_pending_o(cfg_pending),
      .qmon_req_o   (qmon_req),
      .qmon_rsp_i   (qmon_rsp),
      .adapt_ctrl_o (adapt_ctrl),
      .irq_o        (irq_o)
  );



  assign soft_rst = mode_ctrl.dp_reset;

  // Front end
  assign adc_word.valid = adc_valid_i;
  assign adc_word.code = adc_data_i;

  sw_front_end u_front_end (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adc_i        (adc_word),
      .fe_switch_i  (fe_switch),
      .sample_o     (sample_word),
      .clip_o       (adc_clip)
  );

  // Interpolator, NCO and compactor
  sw_interp u_interp (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .sample_i     (sample_word),
      .nco_ctrl_i   (nco_ctrl),
      .switch_req_i (switch_req),
      .switch_ack_o (switch_ack),
      .fe_switch_o  (fe_switch),
      .bit_word_o   (bit_word),
      .nco_index_o  (nco_index),
      .period_o     (nco_period),
      .clamp_o      (nco_clamp)
  );

  // Defect detector, which also marks erasures at the framer input
  sw_defect u_defect (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .soft_rst_i    (soft_rst),
      .mode_ctrl_i   (mode_ctrl),
      .cfg_active_i  (cfg_active),
      .cfg_pending_i (cfg_pending),
      .bit_word_i    (bit_word),
      .detect_i      (selected_word),
      .defect_o      (defect),
      .detect_o      (framer_in),
      .envelope_mid_o(envelope_mid),
      .defect_mark_o (defect_mark)
  );

  // Baseline loop and limit equalizer
  sw_asym u_asym (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .soft_rst_i    (soft_rst),
      .mode_ctrl_i   (mode_ctrl),
      .cfg_active_i  (cfg_active),
      .cfg_pending_i (cfg_pending),
      .adapt_ctrl_i  (adapt_ctrl),
      .defect_i      (defect),
      .lock_state_i  (lock_state),
      .decision_i    (decision_word),
      .reinit_i      (adapt_reinit),
      .envelope_mid_i(envelope_mid),
      .bit_word_i    (bit_word),
      .corrected_o   (corrected_word),
      .limited_o     (limited_word),
      .baseline_o    (baseline)
  );

  // Threshold detector and RLL corrector
  sw_detect u_detect (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .bit_word_i       (limited_word),
      .lock_state_i     (lock_state),
      .decision_o       (decision_word),
      .detect_o         (threshold_word),
      .rll_corrections_o(rll_corrections)
  );

  // Timing loop. A decision word's defect mark and its kind reach the framer input 5 clocks
  // after decision word k + 12, 4 clocks after the word k + 12 enters the verdict queue.
  sw_timing_loop #(
      .VERDICT_WORDS (12),
      .VERDICT_CLOCKS(4)
  ) u_timing_loop (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .decision_i       (decision_word),
      .sync_i           (sync_event),
      .frame_lost_i     (frame_lost),
      .restart_i        (lqc_restart),
      .hold_req_i       (defect.freeze),
      .mark_valid_i     (framer_in.valid),
      .mark_index_i     (framer_in.index),
      .defect_mark_i    (defect_mark),
      .nco_ctrl_o       (nco_ctrl),
      .lock_state_o     (lock_state),
      .freq_o           (loop_freq),
      .lock_acquired_o  (lock_acquired),
      .lock_lost_o      (lock_lost),
      .hold_expired_o   (hold_expired),
      .acq_restart_o    (acq_restart),
      .phase_err_o      (phase_err),
      .residual_o       (timing_residual),
      .word_kind_valid_o(word_kind_valid),
      .word_kind_o      (word_kind)
  );

  // Adaptive equalizer
  sw_adeq u_adeq (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .bit_word_i   (corrected_word),
      .decision_i   (decision_word),
      .reinit_i     (adapt_reinit),
      .eq_word_o    (eq_word),
      .error_o      (adeq_error),
      .tap_o        (eq_tap)
  );

  // Adaptive Viterbi detector
  sw_viterbi u_viterbi (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .reinit_i     (adapt_reinit),
      .eq_word_i    (eq_word),
      .detect_o     (viterbi_word),
      .margin_o     (vit_margin),
      .error_o      (branch_error),
      .levels_o     (vit_level)
  );

  // Per-mode detector select
  sw_detect_select u_detect_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .viterbi_i    (viterbi_word),
      .threshold_i  (threshold_word),
      .detect_o     (selected_word),
      .disagree_o   (disagree)
  );

  // Lock-quality check
  sw_lqc #(
      .RESIDUAL_WORDS     (14),
      .RESIDUAL_CLOCKS    (3),
      .ADEQ_ERROR_WORDS   (14),
      .ADEQ_ERROR_CLOCKS  (2),
      .BRANCH_ERROR_WORDS (0),
      .BRANCH_ERROR_CLOCKS(2)
  ) u_lqc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .detect_i         (framer_in),
      .defect_mark_i    (defect_mark),
      .decision_i       (decision_word),
      .adapt_ctrl_i     (adapt_ctrl),
      .residual_i       (timing_residual),
      .adeq_error_i     (adeq_error),
      .branch_error_i   (branch_error),
      .verdict_o        (quality_verdict),
      .reinit_o         (adapt_reinit),
      .restart_o        (lqc_restart),
      .quality_fail_o   (quality_fail),
      .quality_reinit_o (quality_reinit),
      .quality_restart_o(quality_restart),
      .quality_ok_o     (quality_ok)
  );

  always_comb begin
    disagree_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      disagree_count = disagree_count + (LANE_W + 1)'(disagree[lane]);
    end
  end

  // Sync, framer and packer
  sw_framer u_framer (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .detect_i         (framer_in),
      .word_kind_valid_i(word_kind_valid),
      .word_kind_i      (word_kind),
      .verdict_i        (quality_verdict),
      .nco_index_i      (nco_index),
      .switch_req_o     (switch_req),
      .switch_ack_i     (switch_ack),
      .out_valid_o      (framed_valid),
      .out_word_o       (framed_word),
      .sync_o           (sync_event),
      .frame_locked_o   (frame_locked),
      .frame_confirmed_o(frame_confirmed),
      .sync_found_o     (sync_found),
      .sync_inserted_o  (sync_inserted),
      .frame_lost_o     (frame_lost),
      .slip_o           (slip),
      .switch_done_o    (switch_done)
  );

  // Output FIFO, outside the soft reset
  sw_out_fifo u_out_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .dp_reset_i     (soft_rst),
      .in_valid_i     (framed_valid),
      .in_word_i      (framed_word),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .overflow_o     (fifo_overflow)
  );

  // Quality monitor and capture buffer, outside the soft reset like the registers. Its tap 0
  // is taken before the front end, so the soft reset must hide the ADC words here.
  always_comb begin
    monitor_adc = adc_word;
    monitor_adc.valid = adc_word.valid && !soft_rst;
  end

  sw_qmon u_qmon (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .reg_req_i     (qmon_req),
      .reg_rsp_o     (qmon_rsp),
      .adc_i         (monitor_adc),
      .fe_i          (sample_word),
      .interp_i      (bit_word),
      .eq_i          (eq_word),
      .detect_i      (framer_in),
      .phase_err_i   (phase_err),
      .margin_i      (vit_margin),
      .defect_start_i(defect.start),
      .lock_lost_i   (lock_lost),
      .slip_i        (slip),
      .capture_done_o(capture_done)
  );

  // Events and status
  always_comb begin
    events = '0;
    events.adc_clip = adc_clip;
    events.fifo_overflow = fifo_overflow;
    events.switch_done = switch_done;
    events.fe_switch = fe_switch;
    events.nco_clamp = nco_clamp;
    events.lock_acquired = lock_acquired;
    events.lock_lost = lock_lost;
    events.hold_expired = hold_expired;
    events.acq_restart = acq_restart;
    events.sync_found = sync_found;
    events.sync_inserted = sync_inserted;
    events.frame_lost = frame_lost;
    events.slip = slip;
    events.rll_corrections = rll_corrections;
    events.defect_start = defect.start;
    events.defect_end = defect.stop;
    events.vit_disagree = disagree_count;
    events.capture_done = capture_done;
    events.quality_fail = quality_fail;
    events.quality_reinit = quality_reinit;
    events.quality_restart = quality_restart;
  end

  always_comb begin
    status = '0;
    status.lock_state = lock_state;
    status.frame_locked = frame_locked;
    status.nco_clamped = nco_clamp;
    status.switch_in_flight = switch_req.valid;
    status.nco_period = nco_period;
    status.freq = loop_freq;
    status.defect_active = defect.active;
    status.defect_first = defect.first;
    status.defect_last = defect.last;
    status.baseline = baseline;
    status.eq_tap = eq_tap;
    status.vit_level = vit_level;
    status.quality_ok = quality_ok;
    status.frame_confirmed = frame_confirmed;
  end

  // Output checks
  // The synchronized reset only disables these checks, it is never data
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN_RST(a_tvalid_known, m_axis_tvalid_o, rst_n)
  `SW_ASSERT_KNOWN_RST(a_irq_known, irq_o, rst_n)
  `SW_ASSERT_RST(a_axis_hold, (m_axis_tvalid_o && !m_axis_tready_i) |=> m_axis_tvalid_o, rst_n)
  /* verilator lint_on SYNCASYNCNET */

endmodule
