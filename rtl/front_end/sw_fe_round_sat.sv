// Rounded arithmetic right shift and clamp to the sample range

module sw_fe_round_sat #(
    parameter int IN_W  = 18,
    parameter int SHIFT = 4
) (
    input  logic signed     [IN_W-1:0] value_i,
    output sw_pkg::sample_t            sample_o
);

  import sw_pkg::*;

  localparam int SHIFTED_W = IN_W - SHIFT + 1;
  localparam logic signed [IN_W:0] HALF = (IN_W + 1)'(1) <<< (SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MAX = SHIFTED_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SAMPLE_MIN = -SHIFTED_W'(1 <<< (SAMPLE_W - 1));

  logic signed [       IN_W:0] biased;
  // Only the bits up to the clamp comparison are kept, the rest repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [       IN_W:0] shifted_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SHIFTED_W-1:0] shifted;

  // One guard bit keeps the rounding add from wrapping at the top of the range
  assign biased = {value_i[IN_W-1], value_i} + HALF;
  assign shifted_full = biased >>> SHIFT;
  assign shifted = shifted_full[SHIFTED_W-1:0];

  always_comb begin
    if (shifted > SAMPLE_MAX) begin
      sample_o = SAMPLE_MAX[SAMPLE_W-1:0];
    end else if (shifted < SAMPLE_MIN) begin
      sample_o = SAMPLE_MIN[SAMPLE_W-1:0];
    end else begin
      sample_o = shifted[SAMPLE_W-1:0];
    end
  end

endmodule
