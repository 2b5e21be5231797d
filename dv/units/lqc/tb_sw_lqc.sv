// File-driven testbench of the lock-quality check

module tb_sw_lqc;
  import sw_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int CONFIG_FIELDS = 3;
  localparam int STIM_FIELDS = 44;
  localparam int EXPECT_FIELDS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic soft_rst;
  mode_ctrl_t mode_ctrl;
  mode_words_t active_words, pending_words;
  mode_cfg_t cfg_active, cfg_pending;
  detect_word_t detect;
  logic defect_mark;
  decision_word_t decision;
  timing_residual_t residual;
  adapt_ctrl_t adapt_ctrl;
  detector_error_t adeq_error;
  detector_error_t branch_error;
  quality_verdict_t verdict;
  adapt_reinit_t reinit;
  logic restart;
  logic quality_fail, quality_reinit, quality_restart, quality_ok;

  sw_lqc u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .detect_i         (detect),
      .defect_mark_i    (defect_mark),
      .decision_i       (decision),
      .adapt_ctrl_i     (adapt_ctrl),
      .residual_i       (residual),
      .adeq_error_i     (adeq_error),
      .branch_error_i   (branch_error),
      .verdict_o        (verdict),
      .reinit_o         (reinit),
      .restart_o        (restart),
      .quality_fail_o   (quality_fail),
      .quality_reinit_o (quality_reinit),
      .quality_restart_o(quality_restart),
      .quality_ok_o     (quality_ok)
  );

  always #5 clk = ~clk;

  assign cfg_active  = mode_decode(active_words);
  assign cfg_pending = mode_decode(pending_words);

  `include "sw_unit_tb.svh"

  task automatic drive_idle();
    soft_rst = 1'b0;
    mode_ctrl = '0;
    detect = '0;
    defect_mark = 1'b0;
    decision = '0;
    residual = '0;
    adapt_ctrl = '0;
    adeq_error = '0;
    branch_error = '0;
  endtask

  function automatic detector_error_t error_word(input int base);
    detector_error_t word;
    word = '0;
    word.valid = stim[base][0];
    word.index = stim[base+1][INDEX_W-1:0];
    word.used = stim[base+2][LANES-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      word.error[lane] = stim[base+3+lane][ERROR_W-1:0];
    end
    return word;
  endfunction

  string kind;
  int verdicts = 0;
  int erased = 0;
  int reinits = 0;
  int restarts = 0;

  function automatic bit read_kind();
    return $fscanf(stim_fd, " %s", kind) == 1;
  endfunction

  initial begin
    open_vectors("lqc", WATCHDOG_CLOCKS, STIM_FIELDS, EXPECT_FIELDS);

    active_words  = '0;
    pending_words = '0;
    drive_idle();

    // Configuration lines C (entry, word, value) and clock lines K
    while (read_kind()) begin
      if (kind == "C") begin
        if (!read_stim(CONFIG_FIELDS)) stop("unparsed configuration line");
        if (stim[0] == 0) active_words[stim[1]] = stim[2][31:0];
        else pending_words[stim[1]] = stim[2][31:0];
        continue;
      end
      if (kind != "K") stop({"unknown line kind ", kind});
      if (!read_stim(STIM_FIELDS)) stop("unparsed stimulus line");
      if (!read_expected(EXPECT_FIELDS)) break;

      rst_n = stim[0][0];
      soft_rst = stim[1][0];
      mode_ctrl = '0;
      mode_ctrl.load_active = stim[2][0];
      mode_ctrl.switch_now = stim[3][0];

      residual = '0;
      residual.valid = stim[4][0];
      residual.index = stim[5][INDEX_W-1:0];
      residual.lock_state = lock_state_e'(stim[6][2:0]);
      residual.phase_sum = stim[7][PHASE_SUM_W-1:0];
      residual.phase_count = stim[8][2:0];
      residual.violations = stim[9][2:0];
      residual.lost = stim[10][0];
      residual.offset = stim[41][0];
      adapt_ctrl = '0;
      adapt_ctrl.baseline = stim[42][0];

      detect = '0;
      detect.valid = stim[11][0];
      detect.index = stim[12][INDEX_W-1:0];
      detect.tag = stim[13][$bits(switch_tag_t)-1:0];
      detect.erase = stim[14][LANES-1:0];
      defect_mark = stim[43][0];

      adeq_error = error_word(15);

      decision = '0;
      decision.valid = stim[22][0];
      decision.index = stim[23][INDEX_W-1:0];
      decision.bits = stim[24][LANES-1:0];
      decision.tag = stim[25][$bits(switch_tag_t)-1:0];
      for (int lane = 0; lane < LANES; lane++) begin
        decision.sample[lane] = stim[26+lane][SAMPLE_W-1:0];
        decision.crossing[lane] = stim[30+lane][SAMPLE_W-1:0];
      end

      branch_error = error_word(34);

      // Outputs are registered, so they are checked in the middle of the clock
      @(negedge clk);
      check("verdict.valid", 32'(verdict.valid), expected[0]);
      if (expected[0][0]) begin
        check("verdict.last", 32'(verdict.last), expected[1]);
        check("verdict.erase", 32'(verdict.erase), expected[2]);
        verdicts++;
        erased += int'(verdict.erase);
      end
      check("reinit.valid", 32'(reinit.valid), expected[3]);
      if (expected[3][0]) begin
        check("reinit.baseline", 32'(reinit.baseline), expected[4]);
        check("reinit.taps", 32'(reinit.taps), expected[5]);
        check("reinit.levels", 32'(reinit.levels), expected[6]);
        check("reinit.index", 32'(reinit.index), expected[7]);
        reinits++;
      end
      check("quality_fail", 32'(quality_fail), expected[8]);
      check("quality_reinit", 32'(quality_reinit), expected[9]);
      check("quality_ok", 32'(quality_ok), expected[10]);
      check("restart", 32'(restart), expected[11]);
      check("quality_restart", 32'(quality_restart), expected[11]);
      restarts += int'(restart);
      line++;

      @(posedge clk);
      #1;
    end

    if (verdicts == 0) stop("no verdict checked");
    report($sformatf(
           " (%0d clocks, %0d verdicts, %0d erased, %0d re-inits, %0d restarts)",
           line,
           verdicts,
           erased,
           reinits,
           restarts
           ));
  end

endmodule
