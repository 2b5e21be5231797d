// Baseline loop accumulator: saturation, freeze, loop off and both terms with their gates

module asym_baseline_prop
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input logic                      clk_i,
    input logic                      soft_rst_i,
    input logic        [SHIFT_W-1:0] shift_i,
    input logic        [SHIFT_W-1:0] cross_shift_i,
    input target_e                   target_i,
    input lock_state_e               lock_state_i,
    input logic                      freeze_i,
    input logic                      decision_valid_i,
    input lane_mask_t                bits_i,
    input sample_t     [  LANES-1:0] sample_i,
    input sample_t     [  LANES-1:0] midpoint_i
);

  localparam int WIDE_W = ACC_W + 4;
  localparam base_acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam base_acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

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
      .cross_shift_i   (cross_shift_i),
      .target_i        (target_i),
      .lock_state_i    (lock_state_i),
      .freeze_i        (freeze_i),
      .decision_valid_i(decision_valid_i),
      .bits_i          (bits_i),
      .sample_i        (sample_i),
      .midpoint_i      (midpoint_i),
      .acc_o           (acc)
  );

  // Own copy of the lane-3 history
  logic seen_q;
  logic last_bit_q;
  sample_t last_mid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      seen_q <= 1'b0;
      last_bit_q <= 1'b0;
      last_mid_q <= '0;
    end else if (decision_valid_i) begin
      seen_q <= 1'b1;
      last_bit_q <= bits_i[LANES-1];
      last_mid_q <= midpoint_i[LANES-1];
    end
  end

  // Both terms of the step, written out lane by lane
  logic [LANES:0] level;
  sample_t [LANES-1:0] between;
  logic signed [WIDE_W-1:0] ones_minus_zeros;
  logic signed [WIDE_W-1:0] crossings;
  logic signed [WIDE_W-1:0] digital_term;
  logic signed [WIDE_W-1:0] cross_term;
  logic signed [WIDE_W-1:0] expected;

  always_comb begin
    level = {bits_i, last_bit_q};
    between[0] = (target_i == TARGET_ABBA) ? sample_i[0] : last_mid_q;
    between[1] = (target_i == TARGET_ABBA) ? sample_i[1] : midpoint_i[0];
    between[2] = (target_i == TARGET_ABBA) ? sample_i[2] : midpoint_i[1];
    between[3] = (target_i == TARGET_ABBA) ? sample_i[3] : midpoint_i[2];
    ones_minus_zeros = '0;
    crossings = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ones_minus_zeros += level[lane+1] ? WIDE_W'(1) : -WIDE_W'(1);
      if (level[lane+1] != level[lane] && (lane > 0 || seen_q)) begin
        crossings += WIDE_W'(between[lane]);
      end
    end
    digital_term = '0;
    cross_term   = '0;
    for (int gain = 0; gain <= 15; gain++) begin
      if (shift_i != '0 && 16 - int'(shift_i) == gain) digital_term = ones_minus_zeros <<< gain;
      if (cross_shift_i != '0 && 16 - int'(cross_shift_i) == gain) cross_term = crossings <<< gain;
    end
    if (shift_i >= 16) digital_term = ones_minus_zeros;
    if (lock_state_i == LOCK_FREQ_ACQ) digital_term = '0;
    if (cross_shift_i >= 16) cross_term = crossings;
    if (lock_state_i != LOCK_TRACK) cross_term = '0;
    expected = WIDE_W'(acc) + digital_term + cross_term;
    if (expected > WIDE_W'(ACC_MAX)) expected = WIDE_W'(ACC_MAX);
    if (expected < WIDE_W'(ACC_MIN)) expected = WIDE_W'(ACC_MIN);
  end

  // Inputs and result of the previous clock
  base_acc_t acc_q;
  base_acc_t expected_q;
  logic soft_q;
  logic off_q;
  logic still_q;
  logic step_q;
  logic all_ones_q;
  logic all_zeros_q;
  logic digital_only_q;
  logic freq_acq_q;
  base_acc_t digital_expected_q;
  logic signed [WIDE_W-1:0] digital_expected;

  // Outside TRACK the step is the digital-sum term alone
  always_comb begin
    digital_expected = WIDE_W'(acc) + digital_term;
    if (digital_expected > WIDE_W'(ACC_MAX)) digital_expected = WIDE_W'(ACC_MAX);
    if (digital_expected < WIDE_W'(ACC_MIN)) digital_expected = WIDE_W'(ACC_MIN);
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc;
    expected_q <= expected[ACC_W-1:0];
    soft_q <= soft_rst_i;
    off_q <= shift_i == '0 && cross_shift_i == '0;
    still_q <= !decision_valid_i || freeze_i;
    step_q <= decision_valid_i && !freeze_i;
    all_ones_q <= decision_valid_i && !freeze_i && bits_i == '1 && cross_shift_i == '0 &&
        lock_state_i != LOCK_FREQ_ACQ;
    all_zeros_q <= decision_valid_i && !freeze_i && bits_i == '0 && cross_shift_i == '0 &&
        lock_state_i != LOCK_FREQ_ACQ;
    freq_acq_q <= lock_state_i == LOCK_FREQ_ACQ;
    digital_only_q <= decision_valid_i && !freeze_i && lock_state_i != LOCK_TRACK;
    digital_expected_q <= digital_expected[ACC_W-1:0];
  end

  logic signed [WIDE_W-1:0] change;
  localparam int STEP_MAX = (LANES + (LANES << (SAMPLE_W - 1))) << (BASE_FRAC - 1);

  assign change = WIDE_W'(acc) - WIDE_W'(acc_q);

  always_comb begin
    if (rst_n && start_q == 2'd2 && !soft_q) begin
      // the history matches our own copy
      assert (dut.prev_ok_q == seen_q);
      assert (!seen_q || (dut.prev_bit_q == last_bit_q && dut.prev_mid_q == last_mid_q));
      // a disabled loop is cleared
      assert (!off_q || acc == '0);
      // a frozen loop, or one without a decision word, keeps its value
      assert (off_q || !still_q || acc == acc_q);
      // every step is both terms, saturated
      assert (off_q || !step_q || acc == expected_q);
      // outside TRACK the crossing term adds nothing
      assert (off_q || !digital_only_q || acc == digital_expected_q);
      // in FREQ_ACQ neither term steps
      assert (off_q || !freq_acq_q || acc == acc_q);
      // no step is larger than both largest terms, so nothing wraps
      assert (off_q || (change <= WIDE_W'(STEP_MAX) && change >= -WIDE_W'(STEP_MAX)));
      // at the limits it saturates
      assert (off_q || !all_ones_q || acc_q != ACC_MAX || acc == ACC_MAX);
      assert (off_q || !all_zeros_q || acc_q != ACC_MIN || acc == ACC_MIN);
      // without the crossing term all ones moves it up, all zeros down, unless saturated
      assert (off_q || !all_ones_q || acc_q == ACC_MAX || acc > acc_q);
      assert (off_q || !all_zeros_q || acc_q == ACC_MIN || acc < acc_q);
    end
  end

endmodule
