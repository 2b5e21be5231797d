// Saturating event counter with a synchronous clear

module sw_regs_counter #(
    parameter int WIDTH = 32,
    parameter int INC_W = 1
) (
    input  logic             clk_i,
    // Assertions with $past sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             clear_i,
    input  logic [INC_W-1:0] inc_i,
    output logic [WIDTH-1:0] count_o
);

  `include "sw_assert.svh"

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] base;
  logic [  WIDTH:0] sum;

  // Events of the clearing clock still count
  assign base = clear_i ? '0 : count_q;
  assign sum  = {1'b0, base} + (WIDTH + 1)'(inc_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (sum[WIDTH]) begin
      count_q <= '1;
    end else begin
      count_q <= sum[WIDTH-1:0];
    end
  end

  assign count_o = count_q;

  // Saturation
  `SW_ASSERT(HoldsAtFullScale_A, count_q == '1 && !clear_i |=> count_q == '1)
  `SW_ASSERT(NeverDecreases_A, !clear_i |=> count_q >= $past(count_q))

endmodule
