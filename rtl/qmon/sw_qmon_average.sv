// Windowed average of a value or of its square over 2^log2 samples. A sample is registered,
// squared or passed on, and added to the window sum in three stages, and the sample that
// completes the window writes the sum shifted right by log2 into the result register.

module sw_qmon_average
  import sw_qmon_pkg::*;
#(
    parameter  int VALUE_W = 12,
    parameter  bit SQUARE  = 1'b1,
    parameter  int OUT_W   = 24,
    localparam int TERM_W  = SQUARE ? 2 * VALUE_W - 1 : VALUE_W,
    localparam int SUM_W   = TERM_W + (1 << LOG2_W) - 1
) (
    input logic clk_i,
    // Assertions sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic              restart_i,
    input logic              clear_i,
    input logic [LOG2_W-1:0] log2_i,

    input logic               in_valid_i,
    input logic [VALUE_W-1:0] in_value_i,

    output logic [OUT_W-1:0] result_o,
    output logic             result_valid_o
);

  `include "sw_assert.svh"

  logic sample_valid_q;
  logic [VALUE_W-1:0] sample_q;
  logic term_valid_q;
  logic [TERM_W-1:0] term_q;
  logic [TERM_W-1:0] term;
  logic [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] sum_next;
  logic [SUM_W-1:0] sum_shifted;
  logic [WINDOW_COUNT_W-1:0] count_q;
  logic [WINDOW_COUNT_W-1:0] window_last;
  logic window_complete;
  logic [OUT_W-1:0] result_q;
  logic result_valid_q;

  // Input and square stages
  if (SQUARE) begin : g_square
    // The square of the most negative value needs every bit of TERM_W, so no bit is dropped
    assign term = TERM_W'($signed(sample_q) * $signed(sample_q));
  end else begin : g_plain
    assign term = sample_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      sample_q <= '0;
      term_valid_q <= 1'b0;
      term_q <= '0;
    end else begin
      sample_valid_q <= in_valid_i && !restart_i;
      term_valid_q   <= sample_valid_q && !restart_i;
      if (in_valid_i) begin
        sample_q <= in_value_i;
      end
      if (sample_valid_q) begin
        term_q <= term;
      end
    end
  end

  // Window sum
  assign window_last = WINDOW_COUNT_W'((32'd1 << log2_i) - 32'd1);
  assign window_complete = term_valid_q && count_q == window_last;
  assign sum_next = sum_q + SUM_W'(term_q);
  assign sum_shifted = sum_next >> log2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (restart_i || window_complete) begin
      sum_q   <= '0;
      count_q <= '0;
    end else if (term_valid_q) begin
      sum_q   <= sum_next;
      count_q <= count_q + 1'b1;
    end
  end

  // Result of the last complete window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      result_valid_q <= 1'b0;
    end else if (clear_i) begin
      result_q <= '0;
      result_valid_q <= 1'b0;
    end else if (window_complete && !restart_i) begin
      result_q <= sum_shifted[OUT_W-1:0];
      result_valid_q <= 1'b1;
    end
  end

  assign result_o = result_q;
  assign result_valid_o = result_valid_q;

  // Assertions
  `SW_ASSERT(CountInWindow_A, count_q <= window_last)
  `SW_ASSERT(ResultFits_A, window_complete |-> (sum_shifted >> OUT_W) == '0)
  `SW_ASSERT(ClearRestarts_A, clear_i |-> restart_i)
  `SW_ASSERT(ClearZeroes_A, clear_i |=> !result_valid_q && result_q == '0)
  `SW_ASSERT_KNOWN(ResultKnown_A, {result_valid_o, result_o})

endmodule
