// Quality monitor: jitter and margin averages, run-length histograms and the capture buffer,
// with their registers in the forwarded APB ranges. It is outside the soft reset and only
// observes the datapath.

module sw_qmon
  import sw_pkg::*;
  import sw_qmon_pkg::*;
#(
    // Narrower bins only let a testbench reach saturation
    parameter int BIN_COUNT_W = HIST_COUNT_W
) (
    input logic clk_i,
    // Assertions sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    input adc_word_t    adc_i,
    input sample_word_t fe_i,
    input bit_word_t    interp_i,
    input bit_word_t    eq_i,
    input detect_word_t detect_i,
    input phase_err_t   phase_err_i,
    input vit_margin_t  margin_i,
    input logic         defect_start_i,
    input logic         lock_lost_i,
    input logic         slip_i,

    output logic capture_done_o
);

  `include "sw_assert.svh"

  logic [LOG2_W-1:0] jitter_log2;
  logic [LOG2_W-1:0] margin_log2;
  logic restart;
  logic clear;
  logic [JITTER_OUT_W-1:0] jitter;
  logic jitter_valid;
  logic [VIT_MARGIN_W-1:0] margin;
  logic margin_valid;
  logic [HIST_BINS-1:0][BIN_COUNT_W-1:0] mark_counts;
  logic [HIST_BINS-1:0][BIN_COUNT_W-1:0] space_counts;
  hist_bins_t mark_bins;
  hist_bins_t space_bins;
  cap_cfg_t cap_cfg;
  cap_cmd_t cap_cmd;
  window_req_t window_req;
  cap_status_t cap_status;
  logic window_error;
  logic [CAP_WORD_W-1:0] window_rdata;

  // Registers
  sw_qmon_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .jitter_log2_o (jitter_log2),
      .margin_log2_o (margin_log2),
      .restart_o     (restart),
      .clear_o       (clear),
      .jitter_i      (jitter),
      .jitter_valid_i(jitter_valid),
      .margin_i      (margin),
      .margin_valid_i(margin_valid),
      .mark_bins_i   (mark_bins),
      .space_bins_i  (space_bins),
      .cap_cfg_o     (cap_cfg),
      .cap_cmd_o     (cap_cmd),
      .window_req_o  (window_req),
      .cap_status_i  (cap_status),
      .window_error_i(window_error),
      .window_rdata_i(window_rdata)
  );

  // Jitter, mean square phase error
  sw_qmon_average #(
      .VALUE_W(PHASE_ERR_W),
      .SQUARE (1'b1),
      .OUT_W  (JITTER_OUT_W)
  ) u_jitter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .clear_i       (clear),
      .log2_i        (jitter_log2),
      .in_valid_i    (phase_err_i.valid),
      .in_value_i    (phase_err_i.error),
      .result_o      (jitter),
      .result_valid_o(jitter_valid)
  );

  // Amplitude margin
  sw_qmon_average #(
      .VALUE_W(VIT_MARGIN_W),
      .SQUARE (1'b0),
      .OUT_W  (VIT_MARGIN_W)
  ) u_margin (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart),
      .clear_i       (clear),
      .log2_i        (margin_log2),
      .in_valid_i    (margin_i.valid),
      .in_value_i    (margin_i.margin),
      .result_o      (margin),
      .result_valid_o(margin_valid)
  );

  // Run-length histograms
  sw_qmon_runs #(
      .BIN_COUNT_W(BIN_COUNT_W)
  ) u_runs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .detect_i    (detect_i),
      .mark_bins_o (mark_counts),
      .space_bins_o(space_counts)
  );

  always_comb begin
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      mark_bins[bin]  = HIST_COUNT_W'(mark_counts[bin]);
      space_bins[bin] = HIST_COUNT_W'(space_counts[bin]);
    end
  end

  // Capture buffer
  sw_qmon_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tap_i         (cap_cfg.tap),
      .trigger_i     (cap_cfg.trigger),
      .pre_count_i   (cap_cfg.pre_count),
      .cmd_i         (cap_cmd),
      .adc_i         (adc_i),
      .fe_i          (fe_i),
      .interp_i      (interp_i),
      .eq_i          (eq_i),
      .detect_i      (detect_i),
      .defect_start_i(defect_start_i),
      .lock_lost_i   (lock_lost_i),
      .slip_i        (slip_i),
      .win_setup_i   (window_req.setup),
      .win_access_i  (window_req.access),
      .win_write_i   (window_req.write),
      .win_word_i    (window_req.word),
      .win_error_o   (window_error),
      .win_rdata_o   (window_rdata),
      .state_o       (cap_status.state),
      .triggered_o   (cap_status.triggered),
      .count_o       (cap_status.count),
      .capture_done_o(capture_done_o)
  );

  // Assertions
  logic capturing;
  assign capturing = cap_status.state inside {CAP_ARMED, CAP_TRIGGERED};

  `SW_ASSERT(BusyWindowAnswersError_A, window_req.access && capturing |-> reg_rsp_o.error)
  `SW_ASSERT_KNOWN(CaptureDoneKnown_A, capture_done_o)

endmodule
