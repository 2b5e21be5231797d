// Baseline loop: integrates the running digital sum of the corrected decisions.
// Each decision word adds its imbalance of ones over zeros, scaled by 2^-s, to a
// saturating accumulator whose integer part is the baseline. A freeze or a shift of 0
// stops the loop, and a shift of 0 also clears it.

`include "sw_assert.svh"

module sw_asym_baseline
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     soft_rst_i,
    input  logic       [SHIFT_W-1:0] shift_i,
    input  logic                     freeze_i,
    input  logic                     decision_valid_i,
    input  lane_mask_t               bits_i,
    output base_acc_t                acc_o
);

  localparam int IMBALANCE_W = 4;
  localparam int STEP_W = IMBALANCE_W + BASE_FRAC;
  localparam int SUM_W = ACC_W + 1;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(BASE_FRAC);
  localparam base_acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam base_acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  base_acc_t acc_q;
  base_acc_t acc_d;
  logic signed [IMBALANCE_W-1:0] imbalance;
  logic signed [STEP_W-1:0] step;
  logic [SHIFT_W-1:0] shift;
  logic signed [SUM_W-1:0] sum;

  // Ones minus zeros of the word
  always_comb begin
    imbalance = -IMBALANCE_W'(LANES);
    for (int lane = 0; lane < LANES; lane++) begin
      imbalance = imbalance + (bits_i[lane] ? IMBALANCE_W'(2) : IMBALANCE_W'(0));
    end
  end

  // Gain 2^-s, with shifts past 16 acting as 16
  always_comb begin
    shift = (shift_i > SHIFT_MAX) ? SHIFT_MAX : shift_i;
    step  = STEP_W'(imbalance) <<< (SHIFT_MAX - shift);
    sum   = SUM_W'(acc_q) + SUM_W'(step);
  end

  always_comb begin
    acc_d = acc_q;
    if (shift_i == '0) begin
      acc_d = '0;
    end else if (decision_valid_i && !freeze_i) begin
      if (sum > SUM_W'(ACC_MAX)) acc_d = ACC_MAX;
      else if (sum < SUM_W'(ACC_MIN)) acc_d = ACC_MIN;
      else acc_d = sum[ACC_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (soft_rst_i) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_d;
    end
  end

  assign acc_o = acc_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  // A step never exceeds four half samples and never wraps the sign
  `SW_ASSERT(
      step_bounded,
      soft_rst_i || shift_i == '0 || (SUM_W'(acc_d) - SUM_W'(acc_q) <= SUM_W'(LANES << (BASE_FRAC - 1)) && SUM_W'(acc_q) - SUM_W'(acc_d) <= SUM_W'(LANES << (BASE_FRAC - 1))))
  `SW_ASSERT(frozen_holds,
             soft_rst_i || shift_i == '0 || (decision_valid_i && !freeze_i) || acc_d == acc_q)
  `SW_ASSERT(off_is_zero, $past(shift_i) != '0 || acc_q == '0)
  `SW_ASSERT_KNOWN(acc_known, acc_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
