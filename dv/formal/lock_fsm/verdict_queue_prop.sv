// Verdict queue at a reduced line of 3 words plus 2 clocks, with free words, loss counts,
// verdicts, defect marks, flushes and takes, and loss windows of up to 3 words. The
// reference sums each window as the words enter, where their marks are already known, and
// a line of plain registers carries the outcome. A loss verdict is committed exactly when
// the word that closes a failing window of unmarked TRACK words leaves the line, and never
// otherwise. A no-progress verdict is committed exactly when its own word is unmarked.

module verdict_queue_prop
  import sw_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       flush_i,
    input logic       word_valid_i,
    input bit_index_t word_index_i,
    input logic       counted_i,
    input logic [3:0] violations_i,
    input logic [2:0] big_errors_i,
    input logic [2:0] transitions_i,
    input logic       timeout_i,
    input logic [7:0] loss_viol_limit_i,
    input logic [7:0] loss_window_i,
    input logic       defect_i,
    input logic       take_i
);

  localparam int WORDS = 3;
  localparam int CLOCKS = 2;

  typedef struct packed {
    logic valid;
    bit_index_t index;
    logic defect;
    logic loss_clean;
    logic timeout_clean;
  } reference_t;

  // Marks travel beside the words, and a flush of the queue does not stop them
  reference_t [WORDS-1:0] mark_slot_q;
  reference_t [CLOCKS-1:0] mark_stage_q;

  // The words that the queue should still hold
  reference_t [WORDS-1:0] slot_q;
  reference_t [CLOCKS-1:0] stage_q;

  logic [7:0] words_q;
  logic [7:0] violations_q;
  logic signed [10:0] balance_q;
  logic [7:0] words_next;
  logic [7:0] violations_next;
  logic signed [10:0] balance_next;
  logic window_word;
  logic window_loss;
  logic window_end;
  reference_t entering;
  reference_t mark_word;
  reference_t expected_word;
  logic loss_pending;
  logic timeout_pending;
  logic loss_model_q;
  logic timeout_model_q;

  sw_tl_verdict_queue #(
      .VERDICT_WORDS (WORDS),
      .VERDICT_CLOCKS(CLOCKS)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .flush_i          (flush_i),
      .word_valid_i     (word_valid_i),
      .word_index_i     (word_index_i),
      .counted_i        (counted_i),
      .violations_i     (violations_i),
      .big_errors_i     (big_errors_i),
      .transitions_i    (transitions_i),
      .timeout_i        (timeout_i),
      .loss_viol_limit_i(loss_viol_limit_i),
      .loss_window_i    (loss_window_i),
      .mark_valid_i     (mark_word.valid),
      .mark_index_i     (mark_word.index),
      .defect_mark_i    (mark_word.defect),
      .take_i           (take_i),
      .loss_pending_o   (loss_pending),
      .timeout_pending_o(timeout_pending)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Short windows and limits, fixed for the run, and counts of at most four per word
  logic [7:0] window_first_q;
  logic [7:0] limit_first_q;

  always_ff @(posedge clk_i) begin
    window_first_q <= loss_window_i;
    limit_first_q  <= loss_viol_limit_i;
  end

  always_comb begin
    assume (loss_window_i <= 8'd3 && loss_viol_limit_i <= 8'd3);
    assume (violations_i <= 4'd4 && big_errors_i <= 3'd4 && transitions_i <= 3'd4);
    if (!first_q) assume (loss_window_i == window_first_q && loss_viol_limit_i == limit_first_q);
  end

  // Reference window at entry, where the mark of the word is already known
  assign window_word = word_valid_i && counted_i && !defect_i;
  assign words_next = words_q + 8'd1;
  assign violations_next = violations_q + 8'(violations_i);
  assign balance_next = balance_q + 11'(signed'({1'b0, big_errors_i, 1'b0})) -
      11'(signed'({1'b0, transitions_i}));
  assign window_loss = violations_next > loss_viol_limit_i ||
      (words_next >= loss_window_i && balance_next > 0);
  assign window_end = window_loss || words_next >= loss_window_i;

  always_comb begin
    entering = '0;
    entering.valid = word_valid_i;
    entering.index = word_index_i;
    entering.defect = defect_i;
    entering.loss_clean = window_word && window_loss;
    entering.timeout_clean = timeout_i && !defect_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      violations_q <= '0;
      balance_q <= '0;
      mark_slot_q <= '0;
      mark_stage_q <= '0;
      slot_q <= '0;
      stage_q <= '0;
    end else if (clear_i) begin
      words_q <= '0;
      violations_q <= '0;
      balance_q <= '0;
      mark_slot_q <= '0;
      mark_stage_q <= '0;
      slot_q <= '0;
      stage_q <= '0;
    end else begin
      if (flush_i || (window_word && window_end)) begin
        words_q <= '0;
        violations_q <= '0;
        balance_q <= '0;
      end else if (window_word) begin
        words_q <= words_next;
        violations_q <= violations_next;
        balance_q <= balance_next;
      end

      // Word slots, then clock stages
      mark_stage_q <= {mark_stage_q[CLOCKS-2:0], word_valid_i ? mark_slot_q[WORDS-1] : '0};
      if (word_valid_i) mark_slot_q <= {mark_slot_q[WORDS-2:0], entering};
      if (flush_i) begin
        slot_q  <= '0;
        stage_q <= '0;
      end else begin
        stage_q <= {stage_q[CLOCKS-2:0], word_valid_i ? slot_q[WORDS-1] : '0};
        if (word_valid_i) slot_q <= {slot_q[WORDS-2:0], entering};
      end
    end
  end

  assign mark_word = mark_stage_q[CLOCKS-1];
  assign expected_word = stage_q[CLOCKS-1];

  // Pending flags as they should be
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_model_q <= 1'b0;
      timeout_model_q <= 1'b0;
    end else if (clear_i || flush_i) begin
      loss_model_q <= 1'b0;
      timeout_model_q <= 1'b0;
    end else begin
      loss_model_q <= (expected_word.valid && expected_word.loss_clean) ||
          (loss_model_q && !take_i);
      timeout_model_q <= (expected_word.valid && expected_word.timeout_clean) ||
          (timeout_model_q && !take_i);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (loss_pending == loss_model_q);
      assert (timeout_pending == timeout_model_q);
      assert (!expected_word.valid || (mark_word.valid && mark_word.index == expected_word.index));
    end
  end

endmodule
