// Saturating event counter with a synchronous clear

module sw_regs_counter #(
    parameter  int WIDTH  = 32,
    parameter  int INC_W  = 1,
    // A counter wider than its low word keeps the upper bits from the read of the low word
    parameter  int LOW_W  = WIDTH,
    localparam int HIGH_W = WIDTH > LOW_W ? WIDTH - LOW_W : 1
) (
    input  logic              clk_i,
    // Assertions with $past sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              clear_i,
    input  logic [ INC_W-1:0] inc_i,
    // Read of the low word, unused when the counter has no upper word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              snapshot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ LOW_W-1:0] count_o,
    output logic [HIGH_W-1:0] high_o
);

  `include "sw_assert.svh"

  logic [WIDTH-1:0] count_q;
  logic [  WIDTH:0] sum;

  assign sum = {1'b0, count_q} + (WIDTH + 1)'(inc_i);

  // The clear selects after the adder, so that the APB write path into the counter is a
  // single multiplexer. Events of the clearing clock still count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= WIDTH'(inc_i);
    end else if (sum[WIDTH]) begin
      count_q <= '1;
    end else begin
      count_q <= sum[WIDTH-1:0];
    end
  end

  assign count_o = count_q[LOW_W-1:0];

  // Upper-word snapshot
  if (WIDTH > LOW_W) begin : g_high
    logic [HIGH_W-1:0] high_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_q <= '0;
      end else if (snapshot_i) begin
        high_q <= count_q[WIDTH-1:LOW_W];
      end else if (clear_i) begin
        high_q <= '0;
      end
    end

    assign high_o = high_q;
  end else begin : g_no_high
    assign high_o = '0;
  end

  // Saturation
  `SW_ASSERT(HoldsAtFullScale_A, count_q == '1 && !clear_i |=> count_q == '1)
  `SW_ASSERT(NeverDecreases_A, !clear_i |=> count_q >= $past(count_q))

endmodule
