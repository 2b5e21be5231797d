// Gain stage and FIR rounding never wrap, checked against 32-bit arithmetic

module front_end_sat_prop
  import sw_pkg::*;
(
    input logic                       clk_i,
    input adc_code_t                  code_i,
    input logic signed [OFFSET_W-1:0] offset_i,
    input logic        [  GAIN_W-1:0] gain_i,
    input logic signed [        23:0] fir_sum_i
);

  localparam int FIR_SUM_W = 24;
  localparam int FIR_SHIFT = 8;
  localparam int GAIN_SHIFT = 4;

  sample_t gain_sample;
  sample_t fir_sample;

  sw_fe_gain u_gain (
      .code_i  (code_i),
      .offset_i(offset_i),
      .gain_i  (gain_i),
      .sample_o(gain_sample)
  );

  sw_fe_round_sat #(
      .IN_W (FIR_SUM_W),
      .SHIFT(FIR_SHIFT)
  ) u_fir_round (
      .value_i (fir_sum_i),
      .sample_o(fir_sample)
  );

  function automatic logic signed [31:0] clamp(logic signed [31:0] value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return value;
  endfunction

  logic signed [31:0] gain_exact;
  logic signed [31:0] fir_exact;

  assign gain_exact = ((($signed(
      {24'd0, code_i}
  ) - 32'sd128 - 32'(offset_i)) * $signed(
      {24'd0, gain_i}
  )) + 32'sd8) >>> GAIN_SHIFT;
  assign fir_exact = (32'(fir_sum_i) + 32'sd128) >>> FIR_SHIFT;

  // Clamped when out of range, exact otherwise
  always_comb begin
    assert (32'(gain_sample) == clamp(gain_exact));
    assert (gain_exact <= 511 || gain_sample == 10'sd511);
    assert (gain_exact >= -512 || gain_sample == -10'sd512);
    assert (32'(fir_sample) == clamp(fir_exact));
    assert (fir_exact <= 511 || fir_sample == 10'sd511);
    assert (fir_exact >= -512 || fir_sample == -10'sd512);
  end

endmodule
