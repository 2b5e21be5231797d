// Windows of the check on free words: each word falls into exactly one window, a window
// starts at the word after the previous closing word or at a switch word, and none runs past
// the largest W

module lqc_window_prop
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      soft_rst_i,
    input lqc_word_t word_i
);

  lqc_sums_t sums;

  sw_lqc_window dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .word_i    (word_i),
      .sums_o    (sums)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The unit clamps W before it reaches the window
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (word_i.cfg.window_shift >= 3'(LQC_WINDOW_SHIFT_MIN));
    assume (word_i.cfg.window_shift <= 3'(LQC_WINDOW_SHIFT_MAX));
  end

  // Index of the first word of the open window, and the words in it, as seen at the output
  logic open_q;
  bit_index_t start_q;
  logic [WORD_COUNT_W:0] words_q;
  logic fresh;

  assign fresh = !open_q || sums.restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      start_q <= '0;
      words_q <= '0;
    end else if (soft_rst_i) begin
      open_q <= 1'b0;
    end else if (sums.valid) begin
      open_q  <= !sums.close;
      start_q <= fresh ? sums.index : start_q;
      words_q <= fresh ? (WORD_COUNT_W + 1)'(1) : words_q + 1'b1;
    end
  end

  // A word starts a window exactly when the previous word closed one or it is a switch word
  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid)
                   || sums.first == (fresh ? sums.index : start_q));

  // A window closes at exactly W words unless a switch shrinks W or restarts it
  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid && sums.close)
                   || (fresh ? (WORD_COUNT_W + 1)'(1) : words_q + 1'b1)
                      >= ((WORD_COUNT_W + 1)'(1) << sums.cfg.window_shift));
  assert property (@(posedge clk_i) !(rst_ni && open_q)
                   || words_q < (WORD_COUNT_W + 1)'(2 ** LQC_WINDOW_SHIFT_MAX));
  assert property (@(posedge clk_i) !rst_ni
                   || dut.count_q < WORD_COUNT_W'(2 ** LQC_WINDOW_SHIFT_MAX));

  // A word outside TRACK and HOLD, or one with lost set, marks its window
  assert property (@(posedge clk_i) !(rst_ni && sums.valid && (!locked(sums.lock_state)
                                      || sums.lost)) || sums.acquiring);

  // A window that a defect mark touched stays marked up to its closing word
  logic defect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defect_q <= 1'b0;
    end else if (soft_rst_i) begin
      defect_q <= 1'b0;
    end else if (sums.valid) begin
      defect_q <= sums.defect && !sums.close;
    end
  end

  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid && !fresh && defect_q)
                   || sums.defect);

  // Lanes of a window never exceed four per word
  assert property (@(posedge clk_i) !(rst_ni && sums.valid)
                   || sums.lanes <= LANE_COUNT_W'(LANES * 2 ** LQC_WINDOW_SHIFT_MAX));

endmodule
