// One lane of code centring, offset subtraction and gain

module sw_fe_gain (
    input  sw_pkg::adc_code_t                        code_i,
    input  logic signed       [sw_pkg::OFFSET_W-1:0] offset_i,
    input  logic              [  sw_pkg::GAIN_W-1:0] gain_i,
    output sw_pkg::sample_t                          sample_o
);

  import sw_pkg::*;

  localparam int DIFF_W = ADC_W + 1;
  localparam int PRODUCT_W = DIFF_W + GAIN_W + 1;
  localparam int GAIN_SHIFT = 4;

  logic signed [   DIFF_W-1:0] centered;
  logic signed [   DIFF_W-1:0] difference;
  logic signed [   GAIN_W:0]   gain_signed;
  logic signed [PRODUCT_W-1:0] product;

  // code - 128 is the code with its MSB inverted, sign-extended by one bit
  assign centered = {~code_i[ADC_W-1], ~code_i[ADC_W-1], code_i[ADC_W-2:0]};
  assign difference = centered - DIFF_W'(offset_i);
  assign gain_signed = {1'b0, gain_i};
  assign product = PRODUCT_W'(difference) * PRODUCT_W'(gain_signed);

  sw_fe_round_sat #(
      .IN_W (PRODUCT_W),
      .SHIFT(GAIN_SHIFT)
  ) u_round_sat (
      .value_i (product),
      .sample_o(sample_o)
  );

endmodule
