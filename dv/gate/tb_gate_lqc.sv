// Reset from X on the synthesized sw_lqc, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_lqc;
  `include "sw_gate_mode.svh"

  localparam int RESIDUAL_COUNT_W = 3;

  logic [DETECT_WORD_BITS-1:0] detect_i;
  logic defect_mark_i;
  logic [ADAPT_CTRL_BITS-1:0] adapt_ctrl_i;
  logic [TIMING_RESIDUAL_BITS-1:0] residual_i;
  logic [DETECTOR_ERROR_BITS-1:0] adeq_error_i;
  logic [DETECTOR_ERROR_BITS-1:0] branch_error_i;
  logic [DECISION_WORD_BITS-1:0] decision_i;

  logic [QUALITY_VERDICT_BITS-1:0] verdict_o;
  logic [ADAPT_REINIT_BITS-1:0] reinit_o;
  logic quality_fail_o;
  logic quality_reinit_o;
  logic quality_restart_o;
  logic restart_o;
  logic quality_ok_o;

  sw_lqc dut (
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
      .verdict_o        (verdict_o),
      .reinit_o         (reinit_o),
      .restart_o        (restart_o),
      .quality_fail_o   (quality_fail_o),
      .quality_reinit_o (quality_reinit_o),
      .quality_restart_o(quality_restart_o),
      .quality_ok_o     (quality_ok_o)
  );

  assign input_unknown = mode_inputs_unknown
      || (^{detect_i, defect_mark_i, adapt_ctrl_i, decision_i, residual_i, adeq_error_i, branch_error_i}) === 1'bx;

  // Control outputs: the verdict and re-init valids and the three quality flags in every
  // clock, the erase bit of a valid verdict and the loop flags of a valid re-init. The bit
  // indices are data.
  logic verdict_valid;
  logic verdict_erase;
  logic reinit_valid;
  logic [2:0] reinit_loops;
  assign verdict_valid = verdict_o[QUALITY_VERDICT_BITS-1];
  assign verdict_erase = verdict_o[0];
  assign reinit_valid = reinit_o[ADAPT_REINIT_BITS-1];
  assign reinit_loops = reinit_o[ADAPT_REINIT_BITS-2-:3];

  assign control_unknown = (^{verdict_valid, reinit_valid, restart_o, quality_fail_o, quality_reinit_o, quality_restart_o, quality_ok_o}) === 1'bx
      || (verdict_valid === 1'b1 && (^verdict_erase) === 1'bx)
      || (reinit_valid === 1'b1 && (^reinit_loops) === 1'bx);
  assign data_unknown = (^{verdict_o, reinit_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "verdict valid %b erase %b, re-init valid %b loops %b, restart %b, fail %b reinit %b restart %b ok %b",
        verdict_valid,
        verdict_erase,
        reinit_valid,
        reinit_loops,
        restart_o,
        quality_fail_o,
        quality_reinit_o,
        quality_restart_o,
        quality_ok_o
    );
  endfunction

  int verdicts = 0;
  int erasing_verdicts = 0;
  int reinits = 0;
  int ok_clocks = 0;

  function automatic void check_outputs();
    if (verdict_valid === 1'b1) verdicts++;
    if ((verdict_valid & verdict_erase) === 1'b1) erasing_verdicts++;
    if (reinit_valid === 1'b1) reinits++;
    if (quality_ok_o === 1'b1) ok_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    detect_i <= '0;
    defect_mark_i <= 1'b0;
    adapt_ctrl_i <= '0;
    residual_i <= '0;
    adeq_error_i <= '0;
    branch_error_i <= '0;
    decision_i <= '0;
  endtask

  // One word stream feeds every input in the timing of the block. A decision word enters two
  // clocks ahead of its residual word and the LMS error one clock after it. The framer-input
  // word arrives when the residual 12 words later enters the check's line, and the check
  // judges it two words after that, where the branch error of the same index meets it. The
  // first LMS error word after a reset is dropped by the check, so one extra error word leads
  // each stream. Either reset empties the lines, and the stream starts again.
  localparam int ALIGN_WORDS = 12;
  localparam int ALIGN_CLOCKS = 3;

  logic [INDEX_W-1:0] next_index = '0;
  localparam logic [LOCK_STATE_W-1:0] LOCK_TRACK = 3'd2;

  logic [LOCK_STATE_W-1:0] lock_state = LOCK_TRACK;
  int stream_words = 0;
  logic [ALIGN_CLOCKS-1:0] sent_valid = '0;
  logic [ALIGN_CLOCKS-1:0] sent_leaves = '0;
  logic [ALIGN_CLOCKS-1:0][INDEX_W-1:0] sent_index = '0;

  // Fields in detector_error_t order after the index (four errors, used lanes). Errors are
  // small, and lanes are used and not erased in most words, so that windows are judged and
  // both pass and fail. The lock state stays in TRACK apart from rare excursions.
  function automatic logic [DETECTOR_ERROR_BITS-2-INDEX_W:0] random_errors();
    logic [LANES*ERROR_W-1:0] errors;
    for (int lane = 0; lane < LANES; lane++) begin
      errors[lane*ERROR_W+:ERROR_W] = ERROR_W'($signed(6'($urandom)));
    end
    return {errors, ($urandom % 16) == 0 ? LANES'($urandom) : {LANES{1'b1}}};
  endfunction

  // Fields in timing_residual_t order (valid, index, lock state, phase sum, phase count,
  // violations, lost, offset). The loss flag re-inits every loop, so it is set in one word of
  // 2,048, and the offset flag in one of 1,024.
  function automatic logic [TIMING_RESIDUAL_BITS-1:0] random_residual(
      input logic valid, input logic [INDEX_W-1:0] index);
    return {
      valid,
      index,
      lock_state,
      PHASE_SUM_W'($signed(8'($urandom))),
      RESIDUAL_COUNT_W'($urandom),
      RESIDUAL_COUNT_W'($urandom % 2),
      ($urandom % 2048) == 0,
      ($urandom % 1024) == 0
    };
  endfunction

  task automatic traffic(int count);
    logic [DETECT_WORD_BITS-1:0] word;
    logic valid;
    logic first;
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      if (rst_ni !== 1'b1 || soft_rst_i === 1'b1) begin
        stream_words = 0;
        sent_valid   = '0;
        sent_leaves  = '0;
      end
      if (($urandom % 1000) == 0) lock_state = LOCK_STATE_W'($urandom % LOCK_STATES);
      else if (($urandom % 50) == 0) lock_state = LOCK_TRACK;

      // Residual word, and the decision word of the next one
      valid = ($urandom % 2) != 0;
      first = valid && stream_words == 0;
      residual_i <= random_residual(valid, next_index);
      decision_i <= random_tagged_word(DECISION_WORD_BITS);

      // Branch error of the word that the check judges two clocks from now
      branch_error_i <= {
        sent_leaves[0], sent_index[0] - INDEX_W'((ALIGN_WORDS + 2) * LANES), random_errors()
      };

      // Error word of the residual one clock earlier, or the extra word ahead of a stream
      if (first) adeq_error_i <= {1'b1, next_index - INDEX_W'(LANES), random_errors()};
      else adeq_error_i <= {sent_valid[0], sent_index[0], random_errors()};

      // Framer-input word of the residual that leaves the line now
      word = random_tagged_word(DETECT_WORD_BITS);
      word[DETECT_WORD_BITS-1] = sent_leaves[ALIGN_CLOCKS-1];
      if (($urandom % 16) != 0) word[MASK_LSB+:LANES] = '0;
      word[DETECT_WORD_BITS-2-:INDEX_W] =
          sent_index[ALIGN_CLOCKS-1] - INDEX_W'(ALIGN_WORDS * LANES);
      detect_i <= word;
      defect_mark_i <= ($urandom % 16) == 0;
      if (($urandom % 500) == 0) adapt_ctrl_i <= ADAPT_CTRL_BITS'($urandom);

      sent_valid  = {sent_valid[ALIGN_CLOCKS-2:0], valid};
      sent_leaves = {sent_leaves[ALIGN_CLOCKS-2:0], valid && stream_words >= ALIGN_WORDS};
      sent_index  = {sent_index[ALIGN_CLOCKS-2:0], next_index};
      if (valid) begin
        stream_words++;
        next_index = next_index + INDEX_W'(LANES);
      end
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_lqc", $sformatf(
                 "%0d verdicts, %0d erasing, %0d re-inits, %0d clocks with quality_ok",
                 verdicts,
                 erasing_verdicts,
                 reinits,
                 ok_clocks
                 ));
  end
endmodule
