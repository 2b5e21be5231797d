// Phase detector and frequency evidence of the timing loop.
// Each decision word is turned into the signed sum of its transition errors and counts
// of run-length violations, phase slips and large errors, registered one clock later.
// Violations of marks and spaces are paired, and only the pairs count as clock evidence,
// while an opposite excess of the two is flagged as a slicing offset. Transitions, runs,
// slips and pairs are tracked across word boundaries, and a blank word (held or tagged)
// restarts every tracker so nothing is measured across it.

`include "sw_assert.svh"

module sw_tl_detector
  import sw_pkg::*;
  import sw_tl_pkg::*;
(
    input  logic                           clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           clear_i,
    input  logic                           restart_i,
    input  logic                           word_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only valid, bits, raw, crossing and tag are used
    input  decision_word_t                 decision_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           hold_req_i,
    input  logic           [RUN_LEN_W-1:0] run_min_i,
    input  logic           [RUN_LEN_W-1:0] run_max_i,
    input  logic           [          7:0] slip_level_i,
    input  logic           [          7:0] lock_level_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the sync index is not used
    input  sync_event_t                    sync_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           frame_lost_i,
    output tl_meas_t                       meas_o
);

  typedef logic signed [ERR_W-1:0] error_t;

  // Tracker state
  logic prev_ok_q, prev_ok_d;
  logic prev_bit_q, prev_bit_d;
  logic prev_hold_q, prev_hold_d;
  // Last transition of each direction, index 1 for rising
  logic [1:0] last_ok_q, last_ok_d;
  error_t [1:0] last_error_q, last_error_d;
  logic run_ok_q, run_ok_d;
  logic last_raw_q, last_raw_d;
  logic [RUN_LEN_W-1:0] run_len_q, run_len_d;
  tl_meas_t meas_q, meas_d;

  // Violations not yet paired, short minus long, per polarity
  typedef logic signed [UNPAIRED_W+1:0] pair_sum_t;
  logic signed [UNPAIRED_W-1:0] unpaired_marks_q, unpaired_marks_d;
  logic signed [UNPAIRED_W-1:0] unpaired_spaces_q, unpaired_spaces_d;
  logic [LEAK_W-1:0] leak_count_q, leak_count_d;
  pair_sum_t pairs;
  logic offset;

  logic held;
  logic blank;
  lane_mask_t toggled;
  error_t [LANES-1:0] error;
  lane_mask_t slow_slip, fast_slip, short_run, long_run, big_error, poor_error;
  lane_mask_t mark_run;
  error_t slip_level, lock_level;

  assign held = hold_req_i | prev_hold_q;
  assign blank = held | decision_i.tag.active;
  assign slip_level = error_t'({3'b000, slip_level_i});
  assign lock_level = error_t'({3'b000, lock_level_i});

  // Transitions and their signed errors
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic previous_bit;

      previous_bit = (lane == 0) ? prev_bit_q : decision_i.bits[lane-1];
      toggled[lane] = !blank && (decision_i.bits[lane] != previous_bit) && (lane != 0 || prev_ok_q);

      if (!toggled[lane]) begin
        error[lane] = '0;
      end else if (decision_i.bits[lane]) begin
        error[lane] = error_t'(decision_i.crossing[lane]);
      end else begin
        error[lane] = -error_t'(decision_i.crossing[lane]);
      end

      big_error[lane]  = toggled[lane] && (error[lane] > slip_level || error[lane] < -slip_level);
      poor_error[lane] = toggled[lane] && (error[lane] > lock_level || error[lane] < -lock_level);
    end
  end

  // Slip chains, one per direction. Short or long marks move rising and falling edges
  // apart, so each transition is compared with the last one of its own direction.
  always_comb begin
    logic   [1:0] direction_ok;
    error_t [1:0] direction_error;

    direction_ok = last_ok_q;
    direction_error = last_error_q;
    for (int lane = 0; lane < LANES; lane++) begin
      logic   rising;
      logic   chain_ok;
      error_t chain_error;

      rising = decision_i.bits[lane];
      chain_ok = direction_ok[rising];
      chain_error = direction_error[rising];
      slow_slip[lane] = 1'b0;
      fast_slip[lane] = 1'b0;
      if (toggled[lane]) begin
        slow_slip[lane] = chain_ok && chain_error > slip_level && error[lane] < -slip_level;
        fast_slip[lane] = chain_ok && chain_error < -slip_level && error[lane] > slip_level;
        direction_ok[rising] = 1'b1;
        direction_error[rising] = error[lane];
      end
    end
    last_ok_d = blank ? 2'b00 : direction_ok;
    last_error_d = direction_error;
  end

  // Run-length chain on raw decisions
  always_comb begin
    logic chain_ok;
    logic chain_raw;
    logic [RUN_LEN_W-1:0] chain_len;

    chain_ok  = run_ok_q;
    chain_raw = last_raw_q;
    chain_len = run_len_q;
    for (int lane = 0; lane < LANES; lane++) begin
      short_run[lane] = 1'b0;
      long_run[lane]  = 1'b0;
      mark_run[lane]  = chain_raw;
      if (decision_i.raw[lane] == chain_raw) begin
        if (chain_len != '1) chain_len = chain_len + 1'b1;
      end else begin
        short_run[lane] = !blank && chain_ok && chain_len < run_min_i;
        long_run[lane] = !blank && chain_ok && chain_len > run_max_i;
        chain_len = RUN_LEN_W'(1);
        chain_ok = 1'b1;
        chain_raw = decision_i.raw[lane];
      end
    end
    run_ok_d   = blank ? 1'b0 : chain_ok;
    run_len_d  = chain_len;
    last_raw_d = chain_raw;
  end

  // Pairing of mark and space violations
  always_comb begin
    pair_sum_t marks, spaces;
    pair_sum_t excess;

    marks  = pair_sum_t'(unpaired_marks_q);
    spaces = pair_sum_t'(unpaired_spaces_q);
    for (int lane = 0; lane < LANES; lane++) begin
      if (mark_run[lane]) begin
        marks = marks + pair_sum_t'(short_run[lane]) - pair_sum_t'(long_run[lane]);
      end else begin
        spaces = spaces + pair_sum_t'(short_run[lane]) - pair_sum_t'(long_run[lane]);
      end
    end

    pairs = '0;
    if (blank) begin
      pairs = '0;
    end else if (marks > 0 && spaces > 0) begin
      pairs = (marks < spaces) ? marks : spaces;
      if (pairs > pair_sum_t'(PAIRS_PER_WORD)) pairs = pair_sum_t'(PAIRS_PER_WORD);
    end else if (marks < 0 && spaces < 0) begin
      pairs = (marks > spaces) ? marks : spaces;
      if (pairs < -pair_sum_t'(PAIRS_PER_WORD)) pairs = -pair_sum_t'(PAIRS_PER_WORD);
    end
    marks  = marks - pairs;
    spaces = spaces - pairs;

    excess = spaces - marks;
    offset = !blank && (excess >= pair_sum_t'(OFFSET_LIMIT) || excess <= -pair_sum_t'(OFFSET_LIMIT));

    leak_count_d = leak_count_q + 1'b1;
    if (leak_count_d == '0) begin
      if (marks > 0) marks = marks - 1'b1;
      else if (marks < 0) marks = marks + 1'b1;
      if (spaces > 0) spaces = spaces - 1'b1;
      else if (spaces < 0) spaces = spaces + 1'b1;
    end
    if (marks > pair_sum_t'(UNPAIRED_MAX)) marks = pair_sum_t'(UNPAIRED_MAX);
    if (marks < -pair_sum_t'(UNPAIRED_MAX)) marks = -pair_sum_t'(UNPAIRED_MAX);
    if (spaces > pair_sum_t'(UNPAIRED_MAX)) spaces = pair_sum_t'(UNPAIRED_MAX);
    if (spaces < -pair_sum_t'(UNPAIRED_MAX)) spaces = -pair_sum_t'(UNPAIRED_MAX);
    unpaired_marks_d  = UNPAIRED_W'(marks);
    unpaired_spaces_d = UNPAIRED_W'(spaces);

    if (blank || offset) begin
      unpaired_marks_d  = '0;
      unpaired_spaces_d = '0;
      leak_count_d = '0;
    end
  end

  // Per-word measurement
  always_comb begin
    logic signed [ESUM_W-1:0] error_sum;

    error_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      error_sum = error_sum + ESUM_W'(error[lane]);
    end

    meas_d = '0;
    meas_d.valid = word_i;
    meas_d.hold_req = hold_req_i;
    meas_d.held = held;
    meas_d.error_sum = error_sum;
    meas_d.transitions = CNT3_W'($countones(toggled));
    meas_d.short_runs = (pairs > 0) ? CNT3_W'(2 * pairs) : '0;
    meas_d.long_runs = (pairs < 0) ? CNT3_W'(-2 * pairs) : '0;
    meas_d.offset = offset;
    meas_d.slow_slips = CNT3_W'($countones(slow_slip));
    meas_d.fast_slips = CNT3_W'($countones(fast_slip));
    meas_d.big_errors = CNT3_W'($countones(big_error));
    meas_d.poor_errors = CNT3_W'($countones(poor_error));
    meas_d.sync_found = sync_i.valid;
    meas_d.sync_first = sync_i.first;
    meas_d.sync_distance = sync_i.distance;
    meas_d.frame_lost = frame_lost_i;
    if (!word_i) meas_d = '0;
  end

  // Tracker update on processed words
  always_comb begin
    prev_ok_d   = prev_ok_q;
    prev_bit_d  = prev_bit_q;
    prev_hold_d = prev_hold_q;
    if (word_i) begin
      prev_ok_d   = !blank;
      prev_bit_d  = decision_i.bits[LANES-1];
      prev_hold_d = hold_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_ok_q <= 1'b0;
      prev_bit_q <= 1'b0;
      prev_hold_q <= 1'b0;
      last_ok_q <= '0;
      last_error_q <= '0;
      run_ok_q <= 1'b0;
      last_raw_q <= 1'b0;
      run_len_q <= '0;
      unpaired_marks_q <= '0;
      unpaired_spaces_q <= '0;
      leak_count_q <= '0;
      meas_q <= '0;
    end else if (clear_i || restart_i) begin
      prev_ok_q <= 1'b0;
      prev_bit_q <= 1'b0;
      prev_hold_q <= 1'b0;
      last_ok_q <= '0;
      last_error_q <= '0;
      run_ok_q <= 1'b0;
      last_raw_q <= 1'b0;
      run_len_q <= '0;
      unpaired_marks_q <= '0;
      unpaired_spaces_q <= '0;
      leak_count_q <= '0;
      meas_q <= '0;
    end else begin
      meas_q <= meas_d;
      if (word_i) begin
        prev_ok_q <= prev_ok_d;
        prev_bit_q <= prev_bit_d;
        prev_hold_q <= prev_hold_d;
        last_ok_q <= last_ok_d;
        last_error_q <= last_error_d;
        run_ok_q <= run_ok_d;
        last_raw_q <= last_raw_d;
        run_len_q <= run_len_d;
        unpaired_marks_q <= unpaired_marks_d;
        unpaired_spaces_q <= unpaired_spaces_d;
        leak_count_q <= leak_count_d;
      end
    end
  end

  assign meas_o = meas_q;

  `SW_ASSERT_KNOWN(MeasValidKnown_A, meas_q.valid)
  `SW_ASSERT(BlankQuiet_A, !(meas_q.valid && meas_q.held) || meas_q.transitions == '0)
  `SW_ASSERT(BlankNoRuns_A, !(meas_q.valid && meas_q.held) || meas_q.short_runs == '0)
  `SW_ASSERT(PairsOneWay_A, meas_q.short_runs == '0 || meas_q.long_runs == '0)
  `SW_ASSERT(PairsFitWord_A, meas_q.short_runs + meas_q.long_runs <= CNT3_W'(2 * PAIRS_PER_WORD))
  `SW_ASSERT(UnpairedRange_A, pair_sum_t'(unpaired_marks_q) >= -pair_sum_t'(UNPAIRED_MAX)
                              && pair_sum_t'(unpaired_spaces_q) >= -pair_sum_t'(UNPAIRED_MAX))
  `SW_ASSERT(UnpairedOneWay_A, !(unpaired_marks_q > 0 && unpaired_spaces_q > 0)
                               && !(unpaired_marks_q < 0 && unpaired_spaces_q < 0))

endmodule
