// File-driven testbench of sw_defect

`timescale 1ns / 1ps

module tb_sw_defect;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 1_000_000;
  localparam int STIM_FIELDS = 25;
  localparam int EXPECT_FIELDS = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  bit_word_t bit_word = '0;
  detect_word_t detect_in = '0;
  defect_state_t defect;
  detect_word_t detect_out;
  sample_t envelope_mid;
  logic defect_mark;

  always #6.25 clk = !clk;

  sw_defect dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .bit_word_i   (bit_word),
      .detect_i     (detect_in),
      .defect_o     (defect),
      .detect_o      (detect_out),
      .envelope_mid_o(envelope_mid),
      .defect_mark_o (defect_mark)
  );

  `include "sw_unit_tb.svh"

  // Mode entry words DEF_ENV, DEF_LEVEL, DEF_GUARD and DEF_HYST into a configuration
  function automatic mode_cfg_t to_cfg(logic [31:0] env, logic [31:0] level, logic [31:0] guard,
                                       logic [31:0] hyst);
    mode_words_t words;
    words = '0;
    words[MW_DEF_ENV] = env;
    words[MW_DEF_LEVEL] = level;
    words[MW_DEF_GUARD] = guard;
    words[MW_DEF_HYST] = hyst;
    return mode_decode(words);
  endfunction

  initial begin
    open_vectors("defect", MAX_CLOCKS_DEFAULT, STIM_FIELDS, EXPECT_FIELDS);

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
      cfg_active = to_cfg(stim[4], stim[5], stim[6], stim[7]);
      cfg_pending = to_cfg(stim[8], stim[9], stim[10], stim[11]);
      bit_word.valid = stim[12][0];
      bit_word.index = stim[13][15:0];
      for (int lane = 0; lane < LANES; lane++) bit_word.sample[lane] = stim[14+lane][SAMPLE_W-1:0];
      bit_word.fresh = stim[24][LANES-1:0];
      bit_word.defect = '0;
      bit_word.tag = stim[18][4:0];
      detect_in.valid = stim[19][0];
      detect_in.index = stim[20][15:0];
      detect_in.bits = stim[21][3:0];
      detect_in.erase = stim[22][3:0];
      detect_in.tag = stim[23][4:0];

      // Compare late in the same clock
      @(negedge clk);
      check("defect.freeze", 32'(defect.freeze), expected[0]);
      check("defect.active", 32'(defect.active), expected[1]);
      check("defect.start", 32'(defect.start), expected[2]);
      check("defect.stop", 32'(defect.stop), expected[3]);
      check("defect.first", 32'(defect.first), expected[4]);
      check("defect.last", 32'(defect.last), expected[5]);
      check_detect("detect", detect_out, 6);
      check("envelope_mid", 32'(envelope_mid) & 32'h3ff, expected[11]);
      check("defect_mark", 32'(defect_mark), expected[12]);
      line++;
    end

    report();
  end

endmodule
