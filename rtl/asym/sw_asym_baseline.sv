// Baseline loop: integrates two terms taken from the corrected decisions.
// Each decision word adds its imbalance of ones over zeros, scaled by 2^-s, and the sum of
// the zero-crossing values at its transitions, scaled by 2^-c, to a saturating accumulator
// whose integer part is the baseline. The crossing term waits for the timing loop to track,
// and the digital-sum term waits for it to leave frequency acquisition. A freeze stops the
// loop, and both shifts at 0 clear it. A restart loads the envelope mid-point, skips the
// decision words of earlier bit words and runs the next acq_words decision words at the
// acquisition shift.

`include "sw_assert.svh"

module sw_asym_baseline
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      soft_rst_i,
    input  logic        [SHIFT_W-1:0] shift_i,
    input  logic        [SHIFT_W-1:0] cross_shift_i,
    input  logic        [SHIFT_W-1:0] acq_shift_i,
    input  logic        [  ACQ_W-1:0] acq_words_i,
    input  lock_state_e               lock_state_i,
    input  logic                      freeze_i,
    input  logic                      restart_i,
    input  sample_t                   restart_value_i,
    input  bit_index_t                restart_index_i,
    input  logic                      decision_valid_i,
    input  bit_index_t                decision_index_i,
    input  lane_mask_t                bits_i,
    input  sample_t     [  LANES-1:0] crossing_i,
    output logic                      restart_o,
    output base_acc_t                 acc_o
);

  localparam int IMBALANCE_W = 4;
  // Holds A plus both steps, the crossing step alone reaching 2^26 at c = 1
  localparam int SUM_W = ACC_W + 2;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(BASE_FRAC);
  localparam base_acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam base_acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam int STEP_MAX = (LANES + (LANES << (SAMPLE_W - 1))) << (BASE_FRAC - 1);

  base_acc_t acc_q;
  base_acc_t acc_d;
  logic prev_ok_q;
  logic prev_bit_q;
  logic loop_off;
  logic mode_off;
  logic restart;
  base_acc_t restart_acc;
  logic restart_wait_q;
  bit_index_t restart_index_q;
  logic [ACQ_W-1:0] acq_left_q;
  logic [SHIFT_W-1:0] loop_shift;
  logic skip;
  logic counted;
  bit_index_t distance;
  logic track;
  logic freq_acq;
  logic signed [IMBALANCE_W-1:0] imbalance;
  lane_mask_t toggled;
  cross_sum_t crossing_sum;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] cross_shift;
  logic signed [SUM_W-1:0] step;
  logic signed [SUM_W-1:0] cross_step;
  logic signed [SUM_W-1:0] sum;

  // A restart is ignored while the mode keeps the loop off
  assign mode_off = shift_i == '0 && cross_shift_i == '0;
  assign restart = restart_i && !mode_off;
  assign restart_acc = {restart_value_i, BASE_FRAC'(0)};
  assign loop_shift = (acq_left_q != '0) ? acq_shift_i : shift_i;
  assign loop_off = mode_off || (loop_shift == '0 && cross_shift_i == '0);
  assign track = lock_state_i == LOCK_TRACK;
  assign freq_acq = lock_state_i == LOCK_FREQ_ACQ;

  // Decision words of bit words before the restart word are skipped
  assign distance = decision_index_i - restart_index_q;
  assign skip = restart_wait_q && distance[INDEX_W-1];
  assign counted = decision_valid_i && !skip;

  // Ones minus zeros of the word
  always_comb begin
    imbalance = -IMBALANCE_W'(LANES);
    for (int lane = 0; lane < LANES; lane++) begin
      imbalance = imbalance + (bits_i[lane] ? IMBALANCE_W'(2) : IMBALANCE_W'(0));
    end
  end

  // Crossing values of the transitions
  always_comb begin
    crossing_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic previous_bit;

      previous_bit  = (lane == 0) ? prev_bit_q : bits_i[lane-1];
      toggled[lane] = (bits_i[lane] != previous_bit) && (lane != 0 || prev_ok_q);

      if (toggled[lane]) crossing_sum = crossing_sum + CROSS_W'(crossing_i[lane]);
    end
  end

  // Gains 2^-s and 2^-c, with shifts past 16 acting as 16 and a shift of 0 dropping its term
  always_comb begin
    shift = (loop_shift > SHIFT_MAX) ? SHIFT_MAX : loop_shift;
    cross_shift = (cross_shift_i > SHIFT_MAX) ? SHIFT_MAX : cross_shift_i;
    step = '0;
    cross_step = '0;
    if (loop_shift != '0 && !freq_acq) step = SUM_W'(imbalance) <<< (SHIFT_MAX - shift);
    if (cross_shift_i != '0 && track)
      cross_step = SUM_W'(crossing_sum) <<< (SHIFT_MAX - cross_shift);
    sum = SUM_W'(acc_q) + step + cross_step;
  end

  always_comb begin
    acc_d = acc_q;
    if (restart) begin
      acc_d = restart_acc;
    end else if (loop_off) begin
      acc_d = '0;
    end else if (counted && !freeze_i) begin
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

  // Restart and acquisition phase, counted in decision words whether frozen or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_wait_q <= 1'b0;
      restart_index_q <= '0;
      acq_left_q <= '0;
    end else if (soft_rst_i) begin
      restart_wait_q <= 1'b0;
      restart_index_q <= '0;
      acq_left_q <= '0;
    end else if (restart) begin
      restart_wait_q <= 1'b1;
      restart_index_q <= restart_index_i;
      acq_left_q <= acq_words_i;
    end else if (counted) begin
      restart_wait_q <= 1'b0;
      if (acq_left_q != '0) acq_left_q <= acq_left_q - 1'b1;
    end
  end

  assign restart_o = restart;

  // Lane 3 of the last decision word, frozen or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_ok_q  <= 1'b0;
      prev_bit_q <= 1'b0;
    end else if (soft_rst_i) begin
      prev_ok_q  <= 1'b0;
      prev_bit_q <= 1'b0;
    end else if (decision_valid_i) begin
      prev_ok_q  <= 1'b1;
      prev_bit_q <= bits_i[LANES-1];
    end
  end

  assign acc_o = acc_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  // A step never exceeds both largest terms together and never wraps the sign
  `SW_ASSERT(
      step_bounded,
      soft_rst_i || loop_off || restart || (SUM_W'(acc_d) - SUM_W'(acc_q) <= SUM_W'(STEP_MAX) && SUM_W'(acc_q) - SUM_W'(acc_d) <= SUM_W'(STEP_MAX)))
  `SW_ASSERT(frozen_holds,
             soft_rst_i || loop_off || restart || (counted && !freeze_i) || acc_d == acc_q)
  `SW_ASSERT(restart_loads_mid, restart && !soft_rst_i |=> acc_q == $past(restart_acc))
  `SW_ASSERT(skipped_word_still,
             !(decision_valid_i && skip) || restart || loop_off || acc_d == acc_q)
  `SW_ASSERT(off_is_zero, $past(shift_i) != '0 || $past(cross_shift_i) != '0 || acc_q == '0)
  `SW_ASSERT(history_follows, !$past(rst_ni) || $past(soft_rst_i) || !$past(decision_valid_i)
             || (prev_ok_q && prev_bit_q == $past(bits_i[LANES-1])))
  `SW_ASSERT(history_cleared, !$past(soft_rst_i) || !prev_ok_q)
  `SW_ASSERT(cross_waits_for_track, track || cross_step == '0)
  `SW_ASSERT(sum_waits_for_freq_lock, !freq_acq || step == '0)
  `SW_ASSERT_KNOWN(acc_known, acc_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
