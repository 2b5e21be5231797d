// Baseline loop accumulator: saturation, freeze, loop off, both terms with their gates,
// and the restart with its skipped words and acquisition shift

module asym_baseline_prop
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input logic                      clk_i,
    input logic                      soft_rst_i,
    input logic        [SHIFT_W-1:0] shift_i,
    input logic        [SHIFT_W-1:0] cross_shift_i,
    input logic        [SHIFT_W-1:0] acq_shift_i,
    input logic        [  ACQ_W-1:0] acq_words_i,
    input logic                      restart_i,
    input sample_t                   restart_value_i,
    input bit_index_t                restart_index_i,
    input bit_index_t                decision_index_i,
    input lock_state_e               lock_state_i,
    input logic                      freeze_i,
    input logic                      decision_valid_i,
    input lane_mask_t                bits_i,
    input sample_t     [  LANES-1:0] crossing_i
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
  logic restarted;

  sw_asym_baseline dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .soft_rst_i      (soft_rst_i),
      .shift_i         (shift_i),
      .cross_shift_i   (cross_shift_i),
      .acq_shift_i     (acq_shift_i),
      .acq_words_i     (acq_words_i),
      .lock_state_i    (lock_state_i),
      .freeze_i        (freeze_i),
      .restart_i       (restart_i),
      .restart_value_i (restart_value_i),
      .restart_index_i (restart_index_i),
      .decision_valid_i(decision_valid_i),
      .decision_index_i(decision_index_i),
      .bits_i          (bits_i),
      .crossing_i      (crossing_i),
      .restart_o       (restarted),
      .acc_o           (acc)
  );

  // Own copy of the restart state
  logic waiting_q;
  bit_index_t restart_at_q;
  logic [ACQ_W-1:0] left_q;
  logic mode_off;
  logic restart;
  logic skip;
  logic counted;
  logic [SHIFT_W-1:0] loop_shift;
  logic loop_off;
  bit_index_t distance;

  assign mode_off = shift_i == '0 && cross_shift_i == '0;
  assign restart = restart_i && !mode_off;
  assign distance = decision_index_i - restart_at_q;
  assign skip = waiting_q && distance[INDEX_W-1];
  assign counted = decision_valid_i && !skip;
  assign loop_shift = (left_q != '0) ? acq_shift_i : shift_i;
  assign loop_off = mode_off || (loop_shift == '0 && cross_shift_i == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      waiting_q <= 1'b0;
      restart_at_q <= '0;
      left_q <= '0;
    end else if (restart) begin
      waiting_q <= 1'b1;
      restart_at_q <= restart_index_i;
      left_q <= acq_words_i;
    end else if (counted) begin
      waiting_q <= 1'b0;
      if (left_q != '0) left_q <= left_q - 1'b1;
    end
  end

  // Own copy of the lane-3 history
  logic seen_q;
  logic last_bit_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      seen_q <= 1'b0;
      last_bit_q <= 1'b0;
    end else if (decision_valid_i) begin
      seen_q <= 1'b1;
      last_bit_q <= bits_i[LANES-1];
    end
  end

  // Both terms of the step, written out lane by lane
  logic [LANES:0] level;
  logic signed [WIDE_W-1:0] ones_minus_zeros;
  logic signed [WIDE_W-1:0] crossings;
  logic signed [WIDE_W-1:0] digital_term;
  logic signed [WIDE_W-1:0] cross_term;
  logic signed [WIDE_W-1:0] expected;

  always_comb begin
    level = {bits_i, last_bit_q};
    ones_minus_zeros = '0;
    crossings = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ones_minus_zeros += level[lane+1] ? WIDE_W'(1) : -WIDE_W'(1);
      if (level[lane+1] != level[lane] && (lane > 0 || seen_q)) begin
        crossings += WIDE_W'(crossing_i[lane]);
      end
    end
    digital_term = '0;
    cross_term   = '0;
    for (int gain = 0; gain <= 15; gain++) begin
      if (loop_shift != '0 && 16 - int'(loop_shift) == gain)
        digital_term = ones_minus_zeros <<< gain;
      if (cross_shift_i != '0 && 16 - int'(cross_shift_i) == gain) cross_term = crossings <<< gain;
    end
    if (loop_shift >= 16) digital_term = ones_minus_zeros;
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
  logic restart_q;
  logic mode_off_q;
  base_acc_t loaded_q;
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
    restart_q <= restart;
    mode_off_q <= mode_off;
    loaded_q <= {restart_value_i, BASE_FRAC'(0)};
    off_q <= loop_off && !restart;
    still_q <= !restart && (!counted || freeze_i);
    step_q <= !restart && counted && !freeze_i;
    all_ones_q <= !restart && counted && !freeze_i && bits_i == '1 && cross_shift_i == '0 &&
        lock_state_i != LOCK_FREQ_ACQ;
    all_zeros_q <= !restart && counted && !freeze_i && bits_i == '0 && cross_shift_i == '0 &&
        lock_state_i != LOCK_FREQ_ACQ;
    freq_acq_q <= !restart && lock_state_i == LOCK_FREQ_ACQ;
    digital_only_q <= !restart && counted && !freeze_i && lock_state_i != LOCK_TRACK;
    digital_expected_q <= digital_expected[ACC_W-1:0];
  end

  logic signed [WIDE_W-1:0] change;
  localparam int STEP_MAX = (LANES + (LANES << (SAMPLE_W - 1))) << (BASE_FRAC - 1);

  assign change = WIDE_W'(acc) - WIDE_W'(acc_q);

  always_comb begin
    if (rst_n && start_q == 2'd2 && !soft_q) begin
      // the history matches our own copy
      assert (dut.prev_ok_q == seen_q);
      assert (!seen_q || dut.prev_bit_q == last_bit_q);
      // the restart state matches our own copy
      assert (dut.restart_wait_q == waiting_q);
      assert (!waiting_q || dut.restart_index_q == restart_at_q);
      assert (dut.acq_left_q == left_q);
      // a restart loads the mid-point exactly, and never while the mode keeps the loop off
      assert (!restart_q || acc == loaded_q);
      assert (!mode_off_q || acc == '0);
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
      assert (off_q || restart_q || (change <= WIDE_W'(STEP_MAX) && change >= -WIDE_W'(STEP_MAX)));
      // at the limits it saturates
      assert (off_q || !all_ones_q || acc_q != ACC_MAX || acc == ACC_MAX);
      assert (off_q || !all_zeros_q || acc_q != ACC_MIN || acc == ACC_MIN);
      // without the crossing term all ones moves it up, all zeros down, unless saturated
      assert (off_q || !all_ones_q || acc_q == ACC_MAX || acc > acc_q);
      assert (off_q || !all_zeros_q || acc_q == ACC_MIN || acc < acc_q);
    end
  end

endmodule
