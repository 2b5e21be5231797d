// File-driven testbench of sw_detect

`timescale 1ns / 1ps

module tb_sw_detect;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  bit_word_t bit_word = '0;
  logic signed [SAMPLE_W:0] corrected;
  lock_state_e lock_state = LOCK_TRACK;
  decision_word_t decision;
  detect_word_t detect;
  logic [2:0] corrections;

  always #6.25 clk = !clk;

  sw_detect dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .bit_word_i       (bit_word),
      .lock_state_i     (lock_state),
      .decision_o       (decision),
      .detect_o         (detect),
      .rll_corrections_o(corrections)
  );

  `include "sw_unit_tb.svh"

  task automatic apply_mode(input logic [2:0] field, output mode_cfg_t cfg);
    cfg = '0;
    cfg.detect.target = target_e'(field[0]);
    cfg.detect.rll = rll_e'(field[1]);
    cfg.detect.rll_enable = field[2];
  endtask

  initial begin
    open_vectors("detect", MAX_CLOCKS_DEFAULT, 16, 21);

    // Reset
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (read_vectors()) begin
      mode_cfg_t active;
      mode_cfg_t pending;

      // Drive this clock
      @(posedge clk);
      #1;
      rst_n = stim[0][0];
      soft_rst = stim[1][0];
      mode_ctrl = '0;
      mode_ctrl.load_active = stim[2][0];
      mode_ctrl.switch_now = stim[3][0];
      apply_mode(stim[4][2:0], active);
      apply_mode(stim[5][2:0], pending);
      cfg_active = active;
      cfg_pending = pending;
      bit_word.valid = stim[6][0];
      bit_word.index = stim[7][15:0];
      // The baseline column is applied here, as the asymmetry unit does at the top level
      for (int lane = 0; lane < LANES; lane++) begin
        corrected = (SAMPLE_W + 1)'(sample_t'(stim[8+lane][SAMPLE_W-1:0])) -
            (SAMPLE_W + 1)'(sample_t'(stim[14][SAMPLE_W-1:0]));
        if (corrected > (SAMPLE_W + 1)'(511)) bit_word.sample[lane] = sample_t'(511);
        else if (corrected < -(SAMPLE_W + 1)'(512)) bit_word.sample[lane] = sample_t'(-512);
        else bit_word.sample[lane] = corrected[SAMPLE_W-1:0];
      end
      bit_word.defect = stim[12][3:0];
      bit_word.tag = stim[13][4:0];
      lock_state = lock_state_e'(stim[15][2:0]);

      // Compare late in the same clock
      @(negedge clk);
      check("decision.valid", 32'(decision.valid), expected[0]);
      if (expected[0][0]) begin
        check("decision.index", 32'(decision.index), expected[1]);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("decision.sample[%0d]", lane), 32'(decision.sample[lane]) & 32'h3ff,
                expected[2+lane]);
          check($sformatf("decision.crossing[%0d]", lane), 32'(decision.crossing[lane]) & 32'h3ff,
                expected[6+lane]);
        end
        check("decision.raw", 32'(decision.raw), expected[10]);
        check("decision.bits", 32'(decision.bits), expected[11]);
        check("decision.corrected", 32'(decision.corrected), expected[12]);
        check("decision.defect", 32'(decision.defect), expected[13]);
        check("decision.tag", 32'(decision.tag), expected[14]);
      end
      check_detect("detect", detect, 15);
      check("rll_corrections", 32'(corrections), expected[20]);
      line++;
    end

    report();
  end

endmodule
