// Verdict rules of the lock-quality check on free inputs: windows adjoin, settle and
// failures always erase, re-inits lead by REINIT_LEAD_BITS and blind windows are not judged

module lqc_rules_prop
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
    input timing_residual_t residual_i,
    input detector_error_t  adeq_error_i,
    input detector_error_t  vit_error_i
);

  quality_verdict_t verdict;
  adapt_reinit_t reinit;
  logic quality_fail;
  logic quality_reinit;
  logic quality_ok;

  sw_lqc #(
      .RESIDUAL_WORDS   (0),
      .RESIDUAL_CLOCKS  (0),
      .ADEQ_ERROR_WORDS (0),
      .ADEQ_ERROR_CLOCKS(0),
      .VIT_ERROR_WORDS  (0),
      .VIT_ERROR_CLOCKS (0)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .mode_ctrl_i     (mode_ctrl_i),
      .cfg_active_i    (cfg_active_i),
      .cfg_pending_i   (cfg_pending_i),
      .detect_i        (detect_i),
      .residual_i      (residual_i),
      .adeq_error_i    (adeq_error_i),
      .vit_error_i     (vit_error_i),
      .verdict_o       (verdict),
      .reinit_o        (reinit),
      .quality_fail_o  (quality_fail),
      .quality_reinit_o(quality_reinit),
      .quality_ok_o    (quality_ok)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Streams in step, dense indices, loads exclusive as the registers give them
  bit_index_t next_index_q;
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      started_q <= 1'b0;
    end else if (soft_rst_i) begin
      started_q <= 1'b0;
    end else if (detect_i.valid) begin
      next_index_q <= detect_i.index + INDEX_W'(LANES);
      started_q <= 1'b1;
    end
  end

  always_comb begin
    assume (residual_i.valid == detect_i.valid);
    assume (residual_i.index == detect_i.index);
    assume (adeq_error_i.valid == detect_i.valid);
    assume (vit_error_i.valid == detect_i.valid);
    assume (adeq_error_i.index == detect_i.index);
    assume (vit_error_i.index == detect_i.index);
    assume (!(mode_ctrl_i.load_active && mode_ctrl_i.switch_now));
    if (started_q && detect_i.valid) assume (detect_i.index == next_index_q);
  end

  // Last verdict and whether the words since then are one unbroken run
  logic have_last_q;
  bit_index_t last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_last_q <= 1'b0;
      last_q <= '0;
    end else if (soft_rst_i) begin
      have_last_q <= 1'b0;
    end else if (dut.u_judge.sums_q.valid && dut.u_judge.sums_q.restart) begin
      have_last_q <= 1'b0;
    end else if (verdict.valid) begin
      have_last_q <= 1'b1;
      last_q <= verdict.last;
    end
  end

  // Windows adjoin: a closing window starts right after the previous verdict
  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && have_last_q && !verdict.valid
                                      && dut.u_judge.sums_q.valid && dut.u_judge.sums_q.close
                                      && !dut.u_judge.sums_q.restart)
                   || dut.u_judge.sums_q.first == last_q + 1'b1);

  // Every word is covered within the largest window
  assert property (@(posedge clk_i) !rst_ni
                   || dut.u_window.count_q < WORD_COUNT_W'(2 ** LQC_WINDOW_SHIFT_MAX));

  // Never unflagged while settling, never unflagged when failing or unjudged
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.verdict_d.valid
                                      && !dut.u_judge.verdict_d.erase)
                   || dut.u_judge.settle_close == '0);
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.fail_d)
                   || (dut.u_judge.verdict_d.valid && dut.u_judge.verdict_d.erase));
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.verdict_d.valid
                                      && !dut.u_judge.verdict_d.erase)
                   || dut.u_judge.judged);
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.blind) || !dut.u_judge.judged);

  // Re-inits lead and restart the settle count
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.reinit_d.valid)
                   || dut.u_judge.reinit_d.index
                      == dut.u_judge.sums_q.index + INDEX_W'(REINIT_LEAD_BITS));
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.reinit_d.valid)
                   || dut.u_judge.settle_d == dut.u_judge.sums_q.cfg.settle_windows);

  // The settle count never starts below the clamp
  assert property (@(posedge clk_i) !(rst_ni && dut.u_judge.sums_q.valid)
                   || dut.u_judge.sums_q.cfg.settle_windows >= 4'(LQC_SETTLE_MIN));

endmodule
