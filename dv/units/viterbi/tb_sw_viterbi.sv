// File-driven testbench of sw_viterbi and sw_detect_select

`timescale 1ns / 1ps

module tb_sw_viterbi;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 2_000_000;
  localparam int STIM_FIELDS = 33;
  localparam int EXPECT_FIELDS = 23;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  adapt_ctrl_t adapt_ctrl = '0;
  defect_state_t defect = '0;
  adapt_reinit_t reinit = '0;
  bit_word_t eq_word = '0;
  detect_word_t threshold = '0;
  detect_word_t viterbi;
  vit_margin_t margin;
  detector_error_t branch_error;
  logic signed [VIT_LEVELS-1:0][VIT_LEVEL_W-1:0] levels;
  detect_word_t selected;
  lane_mask_t disagree;

  always #6.25 clk = !clk;

  sw_viterbi dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .reinit_i     (reinit),
      .eq_word_i    (eq_word),
      .detect_o     (viterbi),
      .margin_o     (margin),
      .error_o      (branch_error),
      .levels_o     (levels)
  );

  sw_detect_select u_select (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .viterbi_i    (viterbi),
      .threshold_i  (threshold),
      .detect_o     (selected),
      .disagree_o   (disagree)
  );

  `include "sw_unit_tb.svh"

  int words_out = 0;

  function automatic mode_cfg_t mode_of(input logic [31:0] target, input logic [31:0] level_a,
                                        input logic [31:0] level_b, input logic [31:0] thresh,
                                        input logic [31:0] detector);
    mode_cfg_t cfg;
    cfg = '0;
    cfg.detect.target = target_e'(target[0]);
    cfg.detect.level_a = level_a[LEVEL_W-1:0];
    cfg.detect.level_b = level_b[LEVEL_W-1:0];
    cfg.detect.detector = detector_e'(detector[0]);
    cfg.vit.threshold = thresh[7:0];
    return cfg;
  endfunction

  initial begin
    open_vectors("viterbi", MAX_CLOCKS_DEFAULT, STIM_FIELDS, EXPECT_FIELDS);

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
      cfg_active = mode_of(stim[4], stim[5], stim[6], stim[7], stim[8]);
      cfg_pending = mode_of(stim[9], stim[10], stim[11], stim[12], stim[13]);
      adapt_ctrl = '0;
      adapt_ctrl.levels = stim[14][0];
      defect = '0;
      defect.freeze = stim[15][0];
      eq_word.valid = stim[16][0];
      eq_word.index = stim[17][INDEX_W-1:0];
      for (int lane = 0; lane < LANES; lane++) eq_word.sample[lane] = stim[18+lane][SAMPLE_W-1:0];
      eq_word.defect = stim[22][LANES-1:0];
      eq_word.tag = stim[23][4:0];
      threshold.valid = stim[24][0];
      threshold.index = stim[25][INDEX_W-1:0];
      threshold.bits = stim[26][LANES-1:0];
      threshold.erase = stim[27][LANES-1:0];
      threshold.tag = stim[28][4:0];
      reinit = '0;
      reinit.valid = stim[29][0];
      reinit.levels = stim[30][0];
      reinit.baseline = stim[31][0];
      reinit.index = stim[32][INDEX_W-1:0];

      // Compare late in the same clock
      @(negedge clk);
      if (expected[0][0]) words_out++;
      check_detect("detect", viterbi, 0);
      check("margin.valid", 32'(margin.valid), expected[5]);
      if (expected[5][0]) check("margin.margin", 32'(margin.margin), expected[6]);
      for (int branch = 0; branch < VIT_LEVELS; branch++) begin
        check($sformatf("level[%0d]", branch), 32'(levels[branch]) & 32'h3ff, expected[7+branch]);
      end
      check_detect("select", selected, 17);
      check("disagree", 32'(disagree), expected[22]);
      line++;
    end

    if (words_out == 0) begin
      errors++;
      $display("no decided word expected");
    end
    report($sformatf(" (%0d clocks, %0d decided words)", line, words_out));
  end

endmodule
