// Dropout and bright flags of the envelope followers against the page's rule, written
// again in 32-bit arithmetic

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
        expect_defective_q <= dropout_now || bright_now;
        hold_q <= (dropout_q && dropout_band) || (bright_q && bright_band);
      end
    end
  end

  always_comb begin
    if (rst_n && start_q == 2'd2 && !soft_rst_i) begin
      // the flags follow the rule word by word
      assert (dut.dropout_q == dropout_q);
      assert (dut.bright_q == bright_q);
      assert (cond.valid == expect_valid_q);
      assert (!cond.valid || cond.defective == expect_defective_q);
      // a raised flag does not fall while its envelope is inside the band
      assert (!(cond.valid && hold_q) || cond.defective);
    end
  end

endmodule
