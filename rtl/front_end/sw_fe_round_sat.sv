// Rounded arithmetic right shift and clamp to the sample range

module sw_fe_round_sat #(
    parameter int IN_W  = 18,
    parameter int SHIFT = 4
) (
    input  logic signed     [IN_W-1:0] value_i,
    output sw_pkg::sample_t            sample_o
);

  import sw_pkg::*;

  localparam int ShiftedW = IN_W - SHIFT + 1;
  localparam logic signed [IN_W:0] Half = (IN_W + 1)'(1) <<< (SHIFT - 1);
  localparam logic signed [ShiftedW-1:0] SampleMax = ShiftedW'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [ShiftedW-1:0] SampleMin = -ShiftedW'(1 <<< (SAMPLE_W - 1));

  logic signed [      IN_W:0] biased;
  // Only the bits up to the clamp comparison are kept, the rest repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [      IN_W:0] shifted_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ShiftedW-1:0] shifted;

  // One guard bit keeps the rounding add from wrapping at the top of the range
  assign biased = {value_i[IN_W-1], value_i} + Half;
  assign shifted_full = biased >>> SHIFT;
  assign shifted = shifted_full[ShiftedW-1:0];

  always_comb begin
    if (shifted > SampleMax) begin
      sample_o = SampleMax[SAMPLE_W-1:0];
    end else if (shifted < SampleMin) begin
      sample_o = SampleMin[SAMPLE_W-1:0];
    end else begin
      sample_o = shifted[SAMPLE_W-1:0];
    end
  end

endmodule
