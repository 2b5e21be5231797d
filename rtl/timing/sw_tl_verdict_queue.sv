// Verdict queue of the lock state machine.
// Every decision word enters a word-gated line with its loss and no-progress verdicts and
// leaves it in the clock in which the defect detector delivers the same word to the framer
// input. A verdict is committed there unless a defect or its guards touched the words it
// judged, and waits in a pending flag for the next processed word.

`include "sw_assert.svh"

module sw_tl_verdict_queue
  import sw_pkg::*;
#(
    parameter int VERDICT_WORDS  = 12,
    parameter int VERDICT_CLOCKS = 4
) (
    input  logic       clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic       clear_i,
    input  logic       flush_i,
    input  logic       word_valid_i,
    input  bit_index_t word_index_i,
    input  logic       loss_i,
    input  logic       timeout_i,
    input  logic       start_i,
    input  logic       mark_valid_i,
    input  bit_index_t mark_index_i,
    input  logic       defect_mark_i,
    input  logic       take_i,
    output logic       loss_pending_o,
    output logic       timeout_pending_o
);

  typedef struct packed {
    bit_index_t index;
    logic loss;
    logic timeout;
    logic start;
  } verdict_entry_t;

  verdict_entry_t entry_in;
  verdict_entry_t leaving;
  logic leaving_valid;
  logic overlap_q, overlap_d;
  logic loss_commit;
  logic timeout_commit;
  logic loss_pending_q;
  logic timeout_pending_q;

  assign entry_in = '{index: word_index_i, loss: loss_i, timeout: timeout_i, start: start_i};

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

  // Defect overlap of the open loss window
  always_comb begin
    overlap_d = overlap_q;
    if (leaving_valid) overlap_d = leaving.start ? defect_mark_i : (overlap_q || defect_mark_i);
  end

  assign loss_commit = leaving_valid && leaving.loss && !overlap_d && !flush_i;
  assign timeout_commit = leaving_valid && leaving.timeout && !defect_mark_i && !flush_i;

  // A commit in the clock of a take belongs to the next processed word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overlap_q <= 1'b0;
      loss_pending_q <= 1'b0;
      timeout_pending_q <= 1'b0;
    end else if (clear_i || flush_i) begin
      overlap_q <= 1'b0;
      loss_pending_q <= 1'b0;
      timeout_pending_q <= 1'b0;
    end else begin
      overlap_q <= overlap_d;
      loss_pending_q <= loss_commit || (loss_pending_q && !take_i);
      timeout_pending_q <= timeout_commit || (timeout_pending_q && !take_i);
    end
  end

  assign loss_pending_o = loss_pending_q;
  assign timeout_pending_o = timeout_pending_q;

  `SW_ASSERT(LeavesWithMark_A, !leaving_valid || clear_i || mark_valid_i)
  `SW_ASSERT(LeavesWithItsMark_A,
             !(leaving_valid && mark_valid_i && !clear_i) || leaving.index == mark_index_i)

endmodule
