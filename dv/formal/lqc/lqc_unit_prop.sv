// The whole check on free inputs: every word reaches the window and the judge with W and the
// settle count inside their clamps, whatever the mode entries hold

module lqc_unit_prop
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             soft_rst_i,
    input mode_ctrl_t       mode_ctrl_i,
    input mode_cfg_t        cfg_active_i,
    input mode_cfg_t        cfg_pending_i,
    input detect_word_t     detect_i,
    input logic             defect_mark_i,
    input decision_word_t   decision_i,
    input adapt_ctrl_t      adapt_ctrl_i,
    input timing_residual_t residual_i,
    input detector_error_t  adeq_error_i,
    input detector_error_t  branch_error_i
);

  quality_verdict_t verdict;
  adapt_reinit_t reinit;
  logic quality_fail;
  logic quality_reinit;
  logic quality_restart;
  logic restart;
  logic quality_ok;

  sw_lqc #(
      .RESIDUAL_WORDS     (0),
      .RESIDUAL_CLOCKS    (0),
      .ADEQ_ERROR_WORDS   (0),
      .ADEQ_ERROR_CLOCKS  (0),
      .BRANCH_ERROR_WORDS (0),
      .BRANCH_ERROR_CLOCKS(0)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_rst_i       (soft_rst_i),
      .mode_ctrl_i      (mode_ctrl_i),
      .cfg_active_i     (cfg_active_i),
      .cfg_pending_i    (cfg_pending_i),
      .detect_i         (detect_i),
      .defect_mark_i    (defect_mark_i),
      .decision_i       (decision_i),
      .adapt_ctrl_i     (adapt_ctrl_i),
      .residual_i       (residual_i),
      .adeq_error_i     (adeq_error_i),
      .branch_error_i   (branch_error_i),
      .verdict_o        (verdict),
      .reinit_o         (reinit),
      .restart_o        (restart),
      .quality_fail_o   (quality_fail),
      .quality_reinit_o (quality_reinit),
      .quality_restart_o(quality_restart),
      .quality_ok_o     (quality_ok)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  assert property (@(posedge clk_i) !(rst_ni && dut.u_window.word_q.valid)
                   || (dut.u_window.word_q.cfg.window_shift >= 3'(LQC_WINDOW_SHIFT_MIN)
                       && dut.u_window.word_q.cfg.window_shift <= 3'(LQC_WINDOW_SHIFT_MAX)));
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.sums_q.valid)
                   || dut.u_judge.sums_q.cfg.settle_windows >= 4'(LQC_SETTLE_MIN));

endmodule
