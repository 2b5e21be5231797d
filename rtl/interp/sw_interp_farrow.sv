// One lane of parabolic (alpha = 1/2) Farrow interpolation, three stages

module sw_interp_farrow (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               valid_i,
    input  logic            [sw_pkg::MU_W-1:0] mu_i,
    input  sw_pkg::sample_t [             3:0] window_i,
    input  logic                               boundary_i,
    input  logic                               fresh_i,
    output logic                               valid_o,
    output sw_pkg::sample_t                    sample_o,
    output logic                               boundary_o,
    output logic                               fresh_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int DISTANCE_W = MU_W + 1;
  localparam int CURVE_W = SAMPLE_W + 2;
  localparam int SLOPE_W = SAMPLE_W + 3;
  localparam int INNER_W = 24;
  localparam int OUTER_W = 35;
  localparam int SUM_W = SAMPLE_W + 4;
  localparam int SHIFT = 21;

  logic [2:0] valid_q;
  logic [2:0] boundary_q;
  logic [2:0] fresh_q;

  // Stage 1: coefficients and inner product
  logic signed [CURVE_W-1:0] curve;
  logic signed [SLOPE_W-1:0] slope;
  logic [DISTANCE_W-1:0] distance;
  logic signed [INNER_W-1:0] inner_q;
  logic [DISTANCE_W-1:0] distance_q;
  sample_t base_q;

  assign curve = CURVE_W'(window_i[3]) - CURVE_W'(window_i[2]) - CURVE_W'(window_i[1]) +
      CURVE_W'(window_i[0]);
  assign slope = -SLOPE_W'(window_i[3]) + 3 * SLOPE_W'(window_i[2]) - SLOPE_W'(window_i[1]) -
      SLOPE_W'(window_i[0]);
  assign distance = DISTANCE_W'(mu_i);

  always_ff @(posedge clk_i) begin
    inner_q <= $signed({1'b0, distance}) * INNER_W'(curve) + (INNER_W'(slope) <<< MU_W);
    distance_q <= distance;
    base_q <= window_i[1];
  end

  // Stage 2: outer product
  logic signed [OUTER_W-1:0] outer_q;
  sample_t base2_q;

  always_ff @(posedge clk_i) begin
    outer_q <= $signed({1'b0, distance_q}) * OUTER_W'(inner_q);
    base2_q <= base_q;
  end

  // Stage 3: round, add the base sample and saturate
  logic signed [OUTER_W-1:0] rounded;
  logic signed [  SUM_W-1:0] sum;

  assign rounded = (outer_q + OUTER_W'(1 << (SHIFT - 1))) >>> SHIFT;
  assign sum = SUM_W'(base2_q) + SUM_W'(rounded);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_o <= '0;
    end else if (valid_q[1]) begin
      if (sum > SUM_W'(511)) begin
        sample_o <= 10'sd511;
      end else if (sum < -SUM_W'(512)) begin
        sample_o <= -10'sd512;
      end else begin
        sample_o <= sample_t'(sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      boundary_q <= '0;
      fresh_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      boundary_q <= '0;
      fresh_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      boundary_q <= {boundary_q[1:0], boundary_i && valid_i};
      fresh_q <= {fresh_q[1:0], fresh_i && valid_i};
    end
  end

  assign valid_o = valid_q[2];
  assign boundary_o = boundary_q[2];
  assign fresh_o = fresh_q[2];

  // Checks
  `SW_ASSERT(RoundedFits_A, !valid_q[1] || (rounded < OUTER_W'(4096) && rounded > -OUTER_W'(4096)))
  `SW_ASSERT_KNOWN(ValidKnown_A, valid_o)
  `SW_ASSERT(SampleKnown_A, !valid_o || !$isunknown(sample_o))

endmodule
