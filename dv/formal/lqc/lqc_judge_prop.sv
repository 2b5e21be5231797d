// Verdict rules of the check's judge on free window sums: no bit leaves unflagged while the
// settle count runs or from a failing, blind or skipped window, and re-inits lead by
// REINIT_LEAD_BITS and restart the settle count

module lqc_judge_prop
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            soft_rst_i,
    input logic            load_i,
    input logic      [3:0] load_settle_i,
    input lqc_sums_t       sums_i
);

  quality_verdict_t verdict;
  adapt_reinit_t reinit;
  logic quality_fail;
  logic quality_reinit;
  logic quality_ok;

  sw_lqc_judge dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .load_i          (load_i),
      .load_settle_i   (load_settle_i),
      .sums_i          (sums_i),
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

  // The unit clamps the settle count, and the window marks a word outside TRACK and HOLD
  // or with lost set
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (sums_i.cfg.settle_windows >= 4'(LQC_SETTLE_MIN));
    assume (!sums_i.valid || (locked(sums_i.lock_state) && !sums_i.lost) || sums_i.acquiring);
    assume (load_settle_i >= 4'(LQC_SETTLE_MIN));
  end

  // Never unflagged while settling, and the output agrees
  assert property (@(posedge clk_i) !(rst_ni && dut.verdict_d.valid && !dut.verdict_d.erase)
                   || dut.settle_close == '0);
  assert property (@(posedge clk_i) !(rst_ni && verdict.valid) || quality_ok == !verdict.erase);

  // A failing window erases, and only a judged window can pass
  assert property (@(posedge clk_i) !(rst_ni && dut.fail_d)
                   || (dut.verdict_d.valid && dut.verdict_d.erase));
  assert property (@(posedge clk_i) !(rst_ni && dut.verdict_d.valid && !dut.verdict_d.erase)
                   || dut.judged);
  assert property (@(posedge clk_i) !(rst_ni && dut.blind) || !dut.judged);
  assert property (@(posedge clk_i) !(rst_ni && dut.judged && (dut.fail_mean || dut.fail_msq
                                      || dut.fail_phase || dut.fail_viol))
                   || dut.fail_d);

  // Re-inits lead, restart the settle count, and fire only with a failure or a loss of lock
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid)
                   || dut.reinit_d.index == dut.sums_q.index + INDEX_W'(REINIT_LEAD_BITS));
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid)
                   || dut.settle_d == dut.sums_q.cfg.settle_windows);
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid) || dut.fail_d || dut.loss);
  assert property (@(posedge clk_i) !(rst_ni && quality_reinit) || reinit.valid);

endmodule
