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

  // Violations not yet paired, short minus long, per polarity
  typedef logic signed [UNPAIRED_W+1:0] pair_sum_t;
  typedef logic signed [UNPAIRED_W-1:0] unpaired_t;

  // Runs of the two polarities alternate, so at most WORD_RUNS of each end in one word, and
  // pairing moves a count by at most PAIRS_PER_WORD more
  localparam int WORD_RUNS = (LANES + 1) / 2;
  localparam int CHANGE_MAX = WORD_RUNS + PAIRS_PER_WORD;
  localparam int CHANGE_W = $clog2(CHANGE_MAX + 1) + 1;
  typedef logic signed [CHANGE_W-1:0] change_t;

  // Run length after some lanes without a transition, saturating as the tracker does
  function automatic logic [RUN_LEN_W-1:0] extended_run(logic [RUN_LEN_W-1:0] length,
                                                        logic [RUN_LEN_W-1:0] lanes);
    logic [RUN_LEN_W:0] sum;
    sum = {1'b0, length} + {1'b0, lanes};
    return sum[RUN_LEN_W] ? '1 : sum[RUN_LEN_W-1:0];
  endfunction

  // Leak step towards 0 and clamp of an unpaired count
  function automatic unpaired_t settled(pair_sum_t count, logic leak);
    if (leak && count > 0) count = count - 1'b1;
    else if (leak && count < 0) count = count + 1'b1;
    if (count > pair_sum_t'(UNPAIRED_MAX)) count = pair_sum_t'(UNPAIRED_MAX);
    if (count < -pair_sum_t'(UNPAIRED_MAX)) count = -pair_sum_t'(UNPAIRED_MAX);
    return UNPAIRED_W'(count);
  endfunction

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

  // Run-length tests of a run carried into each lane and of a run inside the word
  lane_mask_t carried_short, carried_long;
  logic [LANES-1:1] inner_short, inner_long;
  lane_mask_t run_end;

  // Pairing state and the counts after the word for every net change
  unpaired_t unpaired_marks_q, unpaired_marks_d;
  unpaired_t unpaired_spaces_q, unpaired_spaces_d;
  logic [LEAK_W-1:0] leak_count_q, leak_count_d;
  logic leak_wrap;
  change_t mark_change, space_change;
  unpaired_t [2*CHANGE_MAX:0] marks_after, spaces_after;
  pair_sum_t standing_excess;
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

  // Run-length tests ahead of the decisions. A run that ends at a lane started either
  // before the word, so its length is run_len + lane, or at an earlier lane, so it is 1 to
  // LANES - 1 long. Both tests come from registers and limits alone, and the raw bits only
  // pick one.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [RUN_LEN_W-1:0] length;

      length = extended_run(run_len_q, RUN_LEN_W'(lane));
      carried_short[lane] = run_ok_q && length < run_min_i;
      carried_long[lane] = run_ok_q && length > run_max_i;
    end

    for (int distance = 1; distance < LANES; distance++) begin
      inner_short[distance] = RUN_LEN_W'(distance) < run_min_i;
      inner_long[distance]  = RUN_LEN_W'(distance) > run_max_i;
    end
  end

  // Run ends on raw decisions
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic previous_raw;
      logic run_short;
      logic run_long;

      previous_raw = (lane == 0) ? last_raw_q : decision_i.raw[lane-1];
      run_end[lane] = decision_i.raw[lane] != previous_raw;
      mark_run[lane] = previous_raw;

      run_short = carried_short[lane];
      run_long = carried_long[lane];
      for (int start = 0; start < lane; start++) begin
        if (run_end[start]) begin
          run_short = inner_short[lane-start];
          run_long  = inner_long[lane-start];
        end
      end
      short_run[lane] = !blank && run_end[lane] && run_short;
      long_run[lane]  = !blank && run_end[lane] && run_long;
    end

    run_len_d = extended_run(run_len_q, RUN_LEN_W'(LANES));
    for (int start = 0; start < LANES; start++) begin
      if (run_end[start]) run_len_d = RUN_LEN_W'(LANES - start);
    end
    run_ok_d   = !blank && (run_ok_q || run_end != '0);
    last_raw_d = decision_i.raw[LANES-1];
  end

  // Violations of the word per polarity
  always_comb begin
    mark_change  = '0;
    space_change = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (mark_run[lane]) begin
        mark_change = mark_change + change_t'(short_run[lane]) - change_t'(long_run[lane]);
      end else begin
        space_change = space_change + change_t'(short_run[lane]) - change_t'(long_run[lane]);
      end
    end
  end

  // Unpaired counts after the word for every net change, from registers alone
  assign leak_wrap = leak_count_q == '1;
  assign standing_excess = pair_sum_t'(unpaired_spaces_q) - pair_sum_t'(unpaired_marks_q);

  always_comb begin
    for (int change = -CHANGE_MAX; change <= CHANGE_MAX; change++) begin
      marks_after[change+CHANGE_MAX] =
          settled(pair_sum_t'(unpaired_marks_q) + pair_sum_t'(change), leak_wrap);
      spaces_after[change+CHANGE_MAX] =
          settled(pair_sum_t'(unpaired_spaces_q) + pair_sum_t'(change), leak_wrap);
    end
  end

  // Pairing of mark and space violations
  always_comb begin
    pair_sum_t marks, spaces;
    pair_sum_t excess;
    change_t mark_net, space_net;

    marks  = pair_sum_t'(unpaired_marks_q) + pair_sum_t'(mark_change);
    spaces = pair_sum_t'(unpaired_spaces_q) + pair_sum_t'(space_change);

    pairs  = '0;
    if (blank) begin
      pairs = '0;
    end else if (marks > 0 && spaces > 0) begin
      pairs = (marks < spaces) ? marks : spaces;
      if (pairs > pair_sum_t'(PAIRS_PER_WORD)) pairs = pair_sum_t'(PAIRS_PER_WORD);
    end else if (marks < 0 && spaces < 0) begin
      pairs = (marks > spaces) ? marks : spaces;
      if (pairs < -pair_sum_t'(PAIRS_PER_WORD)) pairs = -pair_sum_t'(PAIRS_PER_WORD);
    end

    // Pairs take the same count from both sides, so the excess is formed without them
    excess = standing_excess + pair_sum_t'(space_change) - pair_sum_t'(mark_change);
    offset = !blank
        && (excess >= pair_sum_t'(OFFSET_LIMIT) || excess <= -pair_sum_t'(OFFSET_LIMIT));

    mark_net = mark_change - change_t'(pairs);
    space_net = space_change - change_t'(pairs);
    unpaired_marks_d = '0;
    unpaired_spaces_d = '0;
    for (int change = -CHANGE_MAX; change <= CHANGE_MAX; change++) begin
      if (mark_net == change_t'(change)) unpaired_marks_d = marks_after[change+CHANGE_MAX];
      if (space_net == change_t'(change)) unpaired_spaces_d = spaces_after[change+CHANGE_MAX];
    end

    leak_count_d = leak_count_q + 1'b1;
    if (blank || offset) begin
      unpaired_marks_d = '0;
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
