// Verdict rules of the check's judge on free window sums

module lqc_judge_prop
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            soft_rst_i,
    input logic            load_i,
    input logic      [3:0] load_settle_i,
    input lqc_sums_t       sums_i,
    input logic            stale_i,
    input logic            baseline_frozen_i
);

  quality_verdict_t verdict;
  adapt_reinit_t reinit;
  logic quality_fail;
  logic quality_reinit;
  logic quality_restart;
  logic restart;
  logic quality_ok;

  sw_lqc_judge dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .load_i          (load_i),
      .load_settle_i   (load_settle_i),
      .sums_i          (sums_i),
      .stale_i         (stale_i),
      .baseline_frozen_i(baseline_frozen_i),
      .verdict_o       (verdict),
      .reinit_o         (reinit),
      .restart_o        (restart),
      .quality_fail_o   (quality_fail),
      .quality_reinit_o (quality_reinit),
      .quality_restart_o(quality_restart),
      .quality_ok_o     (quality_ok)
  );

  // A restart since the last re-arm: an unflagged verdict, a load, a switch word, a tagged
  // word or a reset
  logic restarted_q;
  logic rearm;

  assign rearm = dut.sums_q.valid
      && (dut.sums_q.restart || dut.sums_q.frame_switch
          || (dut.closed.valid && !dut.closed.erase));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarted_q <= 1'b0;
    end else if (soft_rst_i || load_i) begin
      restarted_q <= 1'b0;
    end else if (dut.restart_d) begin
      restarted_q <= 1'b1;
    end else if (rearm) begin
      restarted_q <= 1'b0;
    end
  end

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The unit clamps the settle count, the window marks a word outside TRACK and HOLD or
  // with lost set, and a window holds at most 32 words
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (sums_i.cfg.settle_windows >= 4'(LQC_SETTLE_MIN));
    assume (!sums_i.valid || (locked(sums_i.lock_state) && !sums_i.lost) || sums_i.acquiring);
    assume (load_settle_i >= 4'(LQC_SETTLE_MIN));
    assume (!sums_i.valid || 16'(sums_i.index - sums_i.first) < 16'(LANES * 32));
  end

  // Never unflagged while settling, and the output agrees with the verdict that leaves
  assert property (@(posedge clk_i) !(rst_ni && dut.closed.valid && !dut.closed.erase)
                   || dut.settle_close == '0);
  assert property (@(posedge clk_i) !(rst_ni && verdict.valid) || quality_ok == !verdict.erase);

  // A failing window erases, and only a judged window can pass
  assert property (@(posedge clk_i) !(rst_ni && dut.fail_d)
                   || (dut.closed.valid && dut.closed.erase));
  assert property (@(posedge clk_i) !(rst_ni && dut.closed.valid && !dut.closed.erase)
                   || dut.judged);
  assert property (@(posedge clk_i) !(rst_ni && dut.blind) || !dut.judged);
  assert property (@(posedge clk_i) !(rst_ni && dut.judged && (dut.fail_mean || dut.fail_msq
                                      || dut.fail_phase || dut.fail_viol))
                   || dut.fail_d);

  // A window that a defect or its guards touched is skipped: it erases, fails nothing and
  // escalates nothing. Only a loss of lock or a slicing offset can re-init with it.
  assert property (@(posedge clk_i) !(rst_ni && dut.sums_q.valid && dut.sums_q.close
                                      && dut.sums_q.defect)
                   || (!dut.judged && !dut.fail_d && !dut.restart_d && dut.closed.erase
                       && !(dut.reinit_d.valid && !dut.loss && !dut.offset_reinit)));

  // So is a window with one to four burst words, and every window with a burst erases
  assert property (@(posedge clk_i) !(rst_ni && dut.sums_q.valid && dut.sums_q.close
                                      && dut.sums_q.bursts != '0
                                      && dut.sums_q.bursts <= BURST_COUNT_W'(BURST_WORDS_MAX))
                   || (!dut.judged && !dut.fail_d && !dut.restart_d
                       && !(dut.reinit_d.valid && !dut.loss && !dut.offset_reinit)));
  assert property (@(posedge clk_i) !(rst_ni && dut.closed.valid && dut.sums_q.bursts != '0)
                   || dut.closed.erase);

  // A verdict leaves with exactly the third valid word after the one that closed its window,
  // unless a switch word or a stale close came between, with the last bit of that window,
  // and erased when its window erased or one of those words ends a burst
  logic [2:0] since_q;
  quality_verdict_t closed_q;
  logic reach_burst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= 3'd7;
      closed_q <= '0;
      reach_burst_q <= 1'b0;
    end else if (soft_rst_i) begin
      since_q <= 3'd7;
      closed_q <= '0;
      reach_burst_q <= 1'b0;
    end else if (dut.sums_q.valid) begin
      if (dut.closed.valid && !stale_i) begin
        since_q <= 3'd0;
        closed_q <= dut.closed;
        reach_burst_q <= 1'b0;
      end else if (dut.sums_q.restart) begin
        since_q <= 3'd7;
      end else if (since_q != 3'd7) begin
        since_q <= since_q + 1'b1;
        reach_burst_q <= reach_burst_q || dut.sums_q.burst;
      end
    end
  end

  assert property (@(posedge clk_i) !rst_ni
                   || dut.verdict_d.valid == (dut.sums_q.valid && !dut.sums_q.restart
                                              && since_q == 3'(REACH_WORDS - 1)));
  assert property (@(posedge clk_i) !(rst_ni && dut.verdict_d.valid)
                   || (dut.verdict_d.last == closed_q.last
                       && dut.verdict_d.erase == (closed_q.erase || reach_burst_q
                                                  || dut.sums_q.burst)));

  // Re-inits lead, restart the settle count, and fire only with a failure, a loss of lock
  // or a slicing offset
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid)
                   || dut.reinit_d.index == dut.sums_q.index + INDEX_W'(REINIT_LEAD_BITS));
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid)
                   || dut.settle_d == dut.sums_q.cfg.settle_windows);
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid) || dut.fail_d || dut.loss
                   || dut.offset_reinit);
  assert property (@(posedge clk_i) !(rst_ni && quality_reinit) || reinit.valid);

  // Inside the settle time a failing window re-inits nothing and restarts nothing
  assert property (@(posedge clk_i)
                   !(rst_ni && dut.reinit_d.valid && !dut.loss && !dut.offset_reinit)
                   || !dut.settling);
  assert property (@(posedge clk_i) !(rst_ni && dut.restart_d) || !dut.settling);
  assert property (@(posedge clk_i) !(rst_ni && dut.reinit_d.valid && dut.restart_d)
                   || dut.loss);

  // A frame-boundary switch word starts the settle time, so it escalates nothing
  assert property (@(posedge clk_i) !(rst_ni && dut.sums_q.valid && dut.sums_q.frame_switch)
                   || (dut.escalation_d == ESCALATE_REINIT && !dut.restart_d
                       && !(dut.reinit_d.valid && !dut.loss && !dut.offset_reinit)));

  // An offset restarts the baseline only where software has not frozen it, and the window
  // that closes with it is blind, so no bit decided before the restart passes
  assert property (@(posedge clk_i)
                   !(rst_ni && dut.reinit_d.valid && dut.reinit_d.baseline && !dut.loss)
                   || !baseline_frozen_i);
  assert property (@(posedge clk_i) !(rst_ni && dut.offset_reinit) || dut.reinit_d.baseline);
  assert property (@(posedge clk_i) !(rst_ni && dut.offset_reinit && dut.sums_q.close)
                   || (dut.blind && dut.closed.erase));

  // Every re-init and restart loads the settle time
  assert property (@(posedge clk_i) !(rst_ni && (dut.reinit_d.valid || dut.restart_d))
                   || dut.hold_d == HOLD_W'(SETTLE_WORDS));

  // One restart at most until an unflagged window, a load or a switch re-arms it
  assert property (@(posedge clk_i) !(rst_ni && dut.restart_d && restarted_q));
  assert property (@(posedge clk_i) !(rst_ni && restart) || quality_restart);

endmodule
