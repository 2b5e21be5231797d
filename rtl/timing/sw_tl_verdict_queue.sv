// Verdict queue and loss windows of the lock state machine.
// Every decision word enters a word-gated line with its loss counts and no-progress verdict
// and leaves it in the clock in which the defect detector delivers the same word to the
// framer input. The loss windows are summed here, over the TRACK words whose defect mark is
// clear, so a window skips every defect and its guards and stretches across them. Committed
// verdicts wait in a pending flag for the next processed word.

`include "sw_assert.svh"

module sw_tl_verdict_queue
  import sw_pkg::*;
  import sw_tl_pkg::*;
#(
    parameter int VERDICT_WORDS  = 12,
    parameter int VERDICT_CLOCKS = 4
) (
    input  logic                    clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    clear_i,
    input  logic                    flush_i,
    input  logic                    word_valid_i,
    input  bit_index_t              word_index_i,
    input  logic                    counted_i,
    input  logic       [  CNT3_W:0] violations_i,
    input  logic       [CNT3_W-1:0] big_errors_i,
    input  logic       [CNT3_W-1:0] transitions_i,
    input  logic                    timeout_i,
    input  logic       [       7:0] loss_viol_limit_i,
    input  logic       [       7:0] loss_window_i,
    input  logic                    mark_valid_i,
    input  bit_index_t              mark_index_i,
    input  logic                    defect_mark_i,
    input  logic                    take_i,
    output logic                    loss_pending_o,
    output logic                    timeout_pending_o
);

  typedef struct packed {
    bit_index_t index;
    logic counted;
    logic [CNT3_W:0] violations;
    logic [CNT3_W-1:0] big_errors;
    logic [CNT3_W-1:0] transitions;
    logic timeout;
  } verdict_entry_t;

  verdict_entry_t entry_in;
  verdict_entry_t leaving;
  logic leaving_valid;
  logic window_word;
  logic [7:0] window_words_q, window_words_d;
  logic [7:0] window_viol_q, window_viol_d;
  logic signed [BALANCE_W-1:0] window_balance_q, window_balance_d;
  logic [8:0] words_next;
  logic [8:0] violations_next;
  logic signed [BALANCE_W-1:0] balance_next;
  logic window_full;
  logic window_loss;
  logic loss_commit;
  logic timeout_commit;
  logic loss_pending_q;
  logic timeout_pending_q;

  assign entry_in = '{
          index: word_index_i,
          counted: counted_i,
          violations: violations_i,
          big_errors: big_errors_i,
          transitions: transitions_i,
          timeout: timeout_i
      };

  sw_word_delay #(
      .WORDS (VERDICT_WORDS),
      .CLOCKS(VERDICT_CLOCKS),
      .WIDTH ($bits(verdict_entry_t))
  ) u_line (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (clear_i || flush_i),
      .in_valid_i (word_valid_i),
      .in_data_i  (entry_in),
      .out_valid_o(leaving_valid),
      .out_data_o (leaving)
  );

  // Loss window over unmarked TRACK words
  assign window_word = leaving_valid && leaving.counted && !defect_mark_i;

  always_comb begin
    words_next = {1'b0, window_words_q} + 9'd1;
    violations_next = {1'b0, window_viol_q} + 9'(leaving.violations);
    balance_next = window_balance_q + $signed(BALANCE_W'({leaving.big_errors, 1'b0})) -
        $signed(BALANCE_W'(leaving.transitions));
    window_full = words_next >= {1'b0, loss_window_i};
    window_loss = violations_next > {1'b0, loss_viol_limit_i} || (window_full && balance_next > 0);

    window_words_d = window_words_q;
    window_viol_d = window_viol_q;
    window_balance_d = window_balance_q;
    if (window_word) begin
      if (window_full || window_loss) begin
        window_words_d = '0;
        window_viol_d = '0;
        window_balance_d = '0;
      end else begin
        window_words_d = words_next[7:0];
        window_viol_d = violations_next[8] ? 8'hFF : violations_next[7:0];
        window_balance_d = balance_next;
      end
    end
  end

  assign loss_commit = window_word && window_loss && !flush_i;
  assign timeout_commit = leaving_valid && leaving.timeout && !defect_mark_i && !flush_i;

  // A commit in the clock of a take belongs to the next processed word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_words_q <= '0;
      window_viol_q <= '0;
      window_balance_q <= '0;
      loss_pending_q <= 1'b0;
      timeout_pending_q <= 1'b0;
    end else if (clear_i || flush_i) begin
      window_words_q <= '0;
      window_viol_q <= '0;
      window_balance_q <= '0;
      loss_pending_q <= 1'b0;
      timeout_pending_q <= 1'b0;
    end else begin
      window_words_q <= window_words_d;
      window_viol_q <= window_viol_d;
      window_balance_q <= window_balance_d;
      loss_pending_q <= loss_commit || (loss_pending_q && !take_i);
      timeout_pending_q <= timeout_commit || (timeout_pending_q && !take_i);
    end
  end

  assign loss_pending_o = loss_pending_q;
  assign timeout_pending_o = timeout_pending_q;

  `SW_ASSERT(LeavesWithMark_A, !leaving_valid || clear_i || mark_valid_i)
  `SW_ASSERT(LeavesWithItsMark_A,
             !(leaving_valid && mark_valid_i && !clear_i) || leaving.index == mark_index_i)
  // A window sums at most 255 words of four transitions
  `SW_ASSERT(WindowBalanceRange_A, window_balance_q >= -1020 && window_balance_q <= 1020)

endmodule
