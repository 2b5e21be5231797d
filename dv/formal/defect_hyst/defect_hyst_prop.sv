// Dropout and bright flags of the envelope followers and the word test against the page's
// rule, written again in 32-bit arithmetic

module defect_hyst_prop
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input logic         clk_i,
    input logic         soft_rst_i,
    input logic         in_valid_i,
    input bit_word_t    bit_word_i,
    input defect_mode_t mode_i
);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  defect_cond_t cond;
  sample_t mid;

  sw_defect_env dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(soft_rst_i),
      .in_valid_i(in_valid_i),
      .bit_word_i(bit_word_i),
      .mode_i    (mode_i),
      .cond_o    (cond),
      .mid_o     (mid)
  );

  // Flags of the last word, and what the next condition word must show
  logic dropout_q;
  logic bright_q;
  logic expect_valid_q;
  logic expect_defective_q;
  logic hold_q;

  // Page rule on the envelopes of the word in the envelope stage
  int   amplitude;
  int   bottom;
  int   dropout_level;
  int   dropout_end;
  int   bright_level;
  int   bright_end;
  logic dropout_now;
  logic bright_now;
  logic dropout_band;
  logic bright_band;

  // Word test on the word in the extremes stage, and the history it needs
  int   reference_q;
  int   deviation_now;
  logic low_now;
  logic high_now;
  int   deviation_q;
  int   previous_deviation_q;
  logic low_q;
  logic high_q;
  logic previous_low_q;
  logic previous_high_q;
  logic [1:0] words_q;
  logic quiet_now;
  logic lifted_now;

  always_comb begin
    int distance;
    int bright_level_now;
    deviation_now = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      distance = int'($signed(dut.samples_q[lane])) * 256 - reference_q;
      deviation_now += (distance < 0) ? -distance : distance;
    end
    bright_level_now = int'(dut.extreme_mode_q.bright_level);
    low_now = bright_level_now != 0 && int'(dut.smallest_q) * 256 - reference_q >
        (bright_level_now + int'(dut.extreme_mode_q.bright_hyst)) * 256;
    high_now = int'(dut.largest_q) * 256 - reference_q > (bright_level_now + 224) * 256;
    quiet_now = words_q == 2'd2 && dropout_level > 128 &&
        deviation_q + previous_deviation_q < (dropout_level - 128) * 8 * 256;
    lifted_now = low_q && previous_low_q && (high_q || previous_high_q);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      reference_q <= 0;
      deviation_q <= 0;
      previous_deviation_q <= 0;
      low_q <= 1'b0;
      high_q <= 1'b0;
      previous_low_q <= 1'b0;
      previous_high_q <= 1'b0;
      words_q <= 2'd0;
    end else if (dut.extreme_valid_q) begin
      reference_q <= reference_q +
          ((((int'(dut.peak_q) + int'(dut.bottom_q)) >>> 1) - reference_q) >>> 6);
      deviation_q <= deviation_now;
      previous_deviation_q <= deviation_q;
      low_q <= low_now;
      high_q <= high_now;
      previous_low_q <= low_q;
      previous_high_q <= high_q;
      if (words_q != 2'd2) words_q <= words_q + 1'b1;
    end
  end

  always_comb begin
    amplitude = int'(dut.peak_q) - int'(dut.bottom_q);
    bottom = int'(dut.bottom_q);
    dropout_level = int'(dut.env_mode_q.dropout_level);
    dropout_end = dropout_level + int'(dut.env_mode_q.dropout_hyst);
    bright_level = int'(dut.env_mode_q.bright_level);
    bright_end = bright_level - int'(dut.env_mode_q.bright_hyst);
    dropout_band = dropout_level != 0 && amplitude < dropout_end * 256;
    bright_band = bright_level != 0 && bottom > bright_end * 256;
    dropout_now = dropout_level != 0 && (amplitude < dropout_level * 256 || (dropout_q && dropout_band));
    bright_now = bright_level != 0 && (bottom > bright_level * 256 || (bright_q && bright_band));
  end

  // Next condition word
  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      dropout_q <= 1'b0;
      bright_q <= 1'b0;
      expect_valid_q <= 1'b0;
      expect_defective_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      expect_valid_q <= dut.env_valid_q;
      if (dut.env_valid_q) begin
        dropout_q <= dropout_now;
        bright_q <= bright_now;
        expect_defective_q <= dropout_now || bright_now || quiet_now || lifted_now;
        hold_q <= (dropout_q && dropout_band) || (bright_q && bright_band);
      end
    end
  end

  always_comb begin
    if (rst_n && start_q == 2'd2 && !soft_rst_i) begin
      // the flags follow the rule word by word
      assert (dut.dropout_q == dropout_q);
      assert (int'(dut.reference_q) == reference_q);
      assert (int'(dut.deviation_q) == deviation_q);
      assert (int'(dut.previous_deviation_q) == previous_deviation_q);
      assert (dut.low_q == low_q && dut.previous_low_q == previous_low_q);
      assert (dut.high_q == high_q && dut.previous_high_q == previous_high_q);
      assert (words_q != 2'd3);
      assert (dut.previous_seen_q == (words_q == 2'd2) && dut.seen_q == (words_q != 2'd0));
      assert (dut.bright_q == bright_q);
      assert (cond.valid == expect_valid_q);
      assert (!cond.valid || cond.defective == expect_defective_q);
      // a raised flag does not fall while its envelope is inside the band
      assert (!(cond.valid && hold_q) || cond.defective);
    end
  end

endmodule
