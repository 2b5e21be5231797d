// Reset from X on the synthesized sw_lqc, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_lqc;
  `include "sw_gate_mode.svh"

  localparam int RESIDUAL_COUNT_W = 3;

  logic [DETECT_WORD_BITS-1:0] detect_i;
  logic [TIMING_RESIDUAL_BITS-1:0] residual_i;
  logic [DETECTOR_ERROR_BITS-1:0] adeq_error_i;

  logic [QUALITY_VERDICT_BITS-1:0] verdict_o;
  logic [ADAPT_REINIT_BITS-1:0] reinit_o;
  logic quality_fail_o;
  logic quality_reinit_o;
  logic quality_ok_o;

  sw_lqc dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_rst_i      (soft_rst_i),
      .mode_ctrl_i     (mode_ctrl_i),
      .cfg_active_i    (cfg_active_i),
      .cfg_pending_i   (cfg_pending_i),
      .detect_i        (detect_i),
      .residual_i      (residual_i),
      .adeq_error_i    (adeq_error_i),
      .verdict_o       (verdict_o),
      .reinit_o        (reinit_o),
      .quality_fail_o  (quality_fail_o),
      .quality_reinit_o(quality_reinit_o),
      .quality_ok_o    (quality_ok_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{detect_i, residual_i, adeq_error_i}) === 1'bx;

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

  assign control_unknown = (^{verdict_valid, reinit_valid, quality_fail_o, quality_reinit_o, quality_ok_o}) === 1'bx
      || (verdict_valid === 1'b1 && (^verdict_erase) === 1'bx)
      || (reinit_valid === 1'b1 && (^reinit_loops) === 1'bx);
  assign data_unknown = (^{verdict_o, reinit_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "verdict valid %b erase %b, re-init valid %b loops %b, fail %b reinit %b ok %b",
        verdict_valid,
        verdict_erase,
        reinit_valid,
        reinit_loops,
        quality_fail_o,
        quality_reinit_o,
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
    residual_i <= '0;
    adeq_error_i <= '0;
  endtask

  // One word stream drives all three inputs with the same running bit index, so that windows
  // fill and are judged. Residuals carry a lock state that changes about every 100 clocks and
  // small sums, and errors are small, so that windows both pass and fail. Fields in
  // timing_residual_t order (valid, index, lock state, phase sum, phase count, violations)
  // and detector_error_t order (valid, index, four errors, used lanes).
  logic [INDEX_W-1:0] word_index = '0;
  logic [LOCK_STATE_W-1:0] lock_state = '0;

  function automatic logic [DETECTOR_ERROR_BITS-2-INDEX_W:0] random_errors();
    logic [LANES*ERROR_W-1:0] errors;
    for (int lane = 0; lane < LANES; lane++)
    errors[lane*ERROR_W+:ERROR_W] = ERROR_W'($signed(6'($urandom)));
    return {errors, LANES'($urandom)};
  endfunction

  task automatic traffic(int count);
    logic [DETECT_WORD_BITS-1:0] word;
    logic valid;
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      valid = ($urandom % 2) != 0;
      lock_state = next_lock_state(lock_state);
      word = random_tagged_word(DETECT_WORD_BITS);
      word[DETECT_WORD_BITS-1] = valid;
      word[DETECT_WORD_BITS-2-:INDEX_W] = word_index;
      detect_i <= word;
      residual_i <= {
        valid,
        word_index,
        lock_state,
        PHASE_SUM_W'($signed(8'($urandom))),
        RESIDUAL_COUNT_W'($urandom),
        RESIDUAL_COUNT_W'($urandom % 2)
      };
      adeq_error_i <= {valid, word_index, random_errors()};
      if (valid) word_index = word_index + INDEX_W'(LANES);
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
