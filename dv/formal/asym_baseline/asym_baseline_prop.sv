// Baseline loop accumulator: saturation, freeze and loop off

module asym_baseline_prop
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input logic                     clk_i,
    input logic                     soft_rst_i,
    input logic       [SHIFT_W-1:0] shift_i,
    input logic                     freeze_i,
    input logic                     decision_valid_i,
    input lane_mask_t               bits_i
);

  localparam int WIDE_W = ACC_W + 1;
  localparam base_acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam base_acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam int STEP_MAX = LANES << (BASE_FRAC - 1);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  base_acc_t acc;

  sw_asym_baseline dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .soft_rst_i      (soft_rst_i),
      .shift_i         (shift_i),
      .freeze_i        (freeze_i),
      .decision_valid_i(decision_valid_i),
      .bits_i          (bits_i),
      .acc_o           (acc)
  );

  // Inputs and result of the previous clock
  base_acc_t acc_q;
  logic soft_q;
  logic off_q;
  logic still_q;
  logic all_ones_q;
  logic all_zeros_q;

  always_ff @(posedge clk_i) begin
    acc_q <= acc;
    soft_q <= soft_rst_i;
    off_q <= shift_i == '0;
    still_q <= !decision_valid_i || freeze_i;
    all_ones_q <= decision_valid_i && !freeze_i && bits_i == '1;
    all_zeros_q <= decision_valid_i && !freeze_i && bits_i == '0;
  end

  logic signed [WIDE_W-1:0] change;

  assign change = WIDE_W'(acc) - WIDE_W'(acc_q);

  always_comb begin
    if (rst_n && start_q == 2'd2 && !soft_q) begin
      // a disabled loop is cleared
      assert (!off_q || acc == '0);
      // a frozen loop, or one without a decision word, keeps its value
      assert (off_q || !still_q || acc == acc_q);
      // no step is larger than four half samples, so nothing wraps
      assert (off_q || (change <= WIDE_W'(STEP_MAX) && change >= -WIDE_W'(STEP_MAX)));
      // at the limits it saturates
      assert (off_q || !all_ones_q || acc_q != ACC_MAX || acc == ACC_MAX);
      assert (off_q || !all_zeros_q || acc_q != ACC_MIN || acc == ACC_MIN);
      // all ones moves it up, all zeros down, unless saturated
      assert (off_q || !all_ones_q || acc_q == ACC_MAX || acc > acc_q);
      assert (off_q || !all_zeros_q || acc_q == ACC_MIN || acc < acc_q);
    end
  end

endmodule
