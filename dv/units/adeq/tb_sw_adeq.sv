// File-driven testbench of sw_adeq

`timescale 1ns / 1ps

module tb_sw_adeq;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 2_000_000;
  localparam int STIM_FIELDS = 46;
  localparam int EXPECT_FIELDS = 26;
  localparam int MODE_FIELDS = 13;
  localparam int ACTIVE_BASE = 6;
  localparam int PENDING_BASE = ACTIVE_BASE + MODE_FIELDS;
  localparam int WORD_BASE = PENDING_BASE + MODE_FIELDS;
  localparam int REINIT_BASE = WORD_BASE + 11;
  localparam int TAP_BASE = 8;
  localparam int ERROR_BASE = TAP_BASE + EQ_TAPS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  adapt_ctrl_t adapt_ctrl = '0;
  defect_state_t defect = '0;
  bit_word_t bit_word = '0;
  decision_word_t decision = '0;
  adapt_reinit_t reinit = '0;
  bit_word_t eq_word;
  detector_error_t error;
  logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps;

  always #6.25 clk = !clk;

  sw_adeq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .bit_word_i   (bit_word),
      .decision_i   (decision),
      .reinit_i     (reinit),
      .eq_word_o    (eq_word),
      .error_o      (error),
      .tap_o        (taps)
  );

  `include "sw_unit_tb.svh"

  // Equalizer fields and PR levels of one mode entry from its stimulus fields
  function automatic mode_cfg_t mode_from(int base);
    mode_cfg_t cfg = '0;
    cfg.eq.mu_shift = stim[base][4:0];
    cfg.eq.leak_shift = stim[base][12:8];
    cfg.detect.target = target_e'(stim[base][16]);
    cfg.detect.level_a = stim[base+1][LEVEL_W-1:0];
    cfg.detect.level_b = stim[base+1][16+:LEVEL_W];
    for (int k = 0; k < EQ_TAPS; k++) cfg.eq.tap_init[k] = stim[base+2+k][COEF_W-1:0];
    return cfg;
  endfunction

  initial begin
    open_vectors("adeq", MAX_CLOCKS_DEFAULT, STIM_FIELDS, EXPECT_FIELDS);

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
      adapt_ctrl = '0;
      adapt_ctrl.taps = stim[4][0];
      defect = '0;
      defect.freeze = stim[5][0];
      cfg_active = mode_from(ACTIVE_BASE);
      cfg_pending = mode_from(PENDING_BASE);
      bit_word.valid = stim[WORD_BASE][0];
      bit_word.index = stim[WORD_BASE+1][INDEX_W-1:0];
      for (int lane = 0; lane < LANES; lane++) begin
        bit_word.sample[lane] = stim[WORD_BASE+2+lane][SAMPLE_W-1:0];
      end
      bit_word.defect = stim[WORD_BASE+6][LANES-1:0];
      bit_word.tag = stim[WORD_BASE+7][4:0];
      decision = '0;
      decision.valid = stim[WORD_BASE+8][0];
      decision.index = stim[WORD_BASE+9][INDEX_W-1:0];
      decision.bits = stim[WORD_BASE+10][LANES-1:0];
      reinit = '0;
      reinit.valid = stim[REINIT_BASE][0];
      reinit.baseline = stim[REINIT_BASE+1][0];
      reinit.taps = stim[REINIT_BASE+1][1];
      reinit.levels = stim[REINIT_BASE+1][2];
      reinit.index = stim[REINIT_BASE+2][INDEX_W-1:0];

      // Compare late in the same clock
      @(negedge clk);
      check("eq_word.valid", 32'(eq_word.valid), expected[0]);
      if (expected[0][0]) begin
        check("eq_word.index", 32'(eq_word.index), expected[1]);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("eq_word.sample[%0d]", lane), 32'(eq_word.sample[lane]) & 32'h3ff,
                expected[2+lane]);
        end
        check("eq_word.defect", 32'(eq_word.defect), expected[6]);
        check("eq_word.tag", 32'(eq_word.tag), expected[7]);
      end
      for (int k = 0; k < EQ_TAPS; k++) begin
        check($sformatf("tap[%0d]", k), 32'(taps[k]) & 32'hffff, expected[TAP_BASE+k]);
      end
      check("error.valid", 32'(error.valid), expected[ERROR_BASE]);
      if (expected[ERROR_BASE][0]) begin
        check("error.index", 32'(error.index), expected[ERROR_BASE+1]);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("error.error[%0d]", lane), 32'(error.error[lane]) & 32'h7ff,
                expected[ERROR_BASE+2+lane]);
        end
        check("error.used", 32'(error.used), expected[ERROR_BASE+6]);
      end
      line++;
    end

    report($sformatf(" (%0d clocks)", line));
  end

endmodule
