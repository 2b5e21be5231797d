// File-driven testbench of sw_asym, with the decision words of the closed loop from the file

`timescale 1ns / 1ps

module tb_sw_asym;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 1_000_000;
  localparam int STIM_FIELDS = 38;
  localparam int EXPECT_FIELDS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  adapt_ctrl_t adapt_ctrl = '0;
  defect_state_t defect = '0;
  lock_state_e lock_state = LOCK_TRACK;
  decision_word_t decision = '0;
  adapt_reinit_t reinit = '0;
  sample_t envelope_mid = '0;
  bit_word_t bit_word = '0;
  bit_word_t corrected;
  bit_word_t limited;
  sample_t baseline;

  always #6.25 clk = !clk;

  sw_asym dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .soft_rst_i    (soft_rst),
      .mode_ctrl_i   (mode_ctrl),
      .cfg_active_i  (cfg_active),
      .cfg_pending_i (cfg_pending),
      .adapt_ctrl_i  (adapt_ctrl),
      .defect_i      (defect),
      .lock_state_i  (lock_state),
      .decision_i    (decision),
      .reinit_i      (reinit),
      .envelope_mid_i(envelope_mid),
      .bit_word_i    (bit_word),
      .corrected_o   (corrected),
      .limited_o     (limited),
      .baseline_o    (baseline)
  );

  `include "sw_unit_tb.svh"

  // Mode entry words ASYM_CTRL, LIMIT_EQ, DETECT_CTRL and ASYM_ACQ into a configuration
  function automatic mode_cfg_t to_cfg(logic [31:0] asym_ctrl, logic [31:0] limit_eq,
                                       logic [31:0] detect_ctrl, logic [31:0] asym_acq);
    mode_words_t words;
    words = '0;
    words[MW_ASYM_ACQ] = asym_acq;
    words[MW_ASYM_CTRL] = asym_ctrl;
    words[MW_LIMIT_EQ] = limit_eq;
    words[MW_DETECT_CTRL] = detect_ctrl;
    return mode_decode(words);
  endfunction

  initial begin
    open_vectors("asym", MAX_CLOCKS_DEFAULT, STIM_FIELDS, EXPECT_FIELDS);

    // Reset
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (read_vectors()) begin
      // Drive this clock
      @(posedge clk);
      #1;
      rst_n = stim[0][0];
      soft_rst = stim[1][0];
      mode_ctrl = '0;
      mode_ctrl.load_active = stim[2][0];
      mode_ctrl.switch_now = stim[3][0];
      cfg_active = to_cfg(stim[4], stim[5], stim[6], stim[30]);
      cfg_pending = to_cfg(stim[7], stim[8], stim[9], stim[31]);
      reinit = '0;
      reinit.valid = stim[32][0];
      reinit.baseline = stim[33][0];
      reinit.taps = stim[34][0];
      reinit.levels = stim[34][1];
      reinit.index = stim[35][INDEX_W-1:0];
      envelope_mid = stim[36][SAMPLE_W-1:0];
      adapt_ctrl = '0;
      adapt_ctrl.baseline = stim[10][0];
      defect = '0;
      defect.freeze = stim[11][0];
      lock_state = lock_state_e'(stim[29][2:0]);
      bit_word.valid = stim[12][0];
      bit_word.index = stim[13][15:0];
      for (int lane = 0; lane < LANES; lane++) bit_word.sample[lane] = stim[14+lane][SAMPLE_W-1:0];
      bit_word.defect = '0;
      bit_word.tag = stim[18][4:0];
      decision = '0;
      decision.valid = stim[19][0];
      decision.index = stim[37][INDEX_W-1:0];
      decision.bits = stim[20][3:0];
      for (int lane = 0; lane < LANES; lane++) begin
        decision.sample[lane]   = stim[21+lane][SAMPLE_W-1:0];
        decision.crossing[lane] = stim[25+lane][SAMPLE_W-1:0];
      end

      // Compare late in the same clock
      @(negedge clk);
      check("corrected.valid", 32'(corrected.valid), expected[0]);
      check("limited.valid", 32'(limited.valid), expected[0]);
      if (expected[0][0]) begin
        check("corrected.index", 32'(corrected.index), expected[1]);
        check("limited.index", 32'(limited.index), expected[1]);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("corrected.sample[%0d]", lane), 32'(corrected.sample[lane]) & 32'h3ff,
                expected[2+lane]);
          check($sformatf("limited.sample[%0d]", lane), 32'(limited.sample[lane]) & 32'h3ff,
                expected[6+lane]);
        end
        check("corrected.tag", 32'(corrected.tag), expected[10]);
        check("limited.tag", 32'(limited.tag), expected[10]);
      end
      check("baseline", 32'(baseline) & 32'h3ff, expected[11]);
      line++;
    end

    report();
  end

endmodule
