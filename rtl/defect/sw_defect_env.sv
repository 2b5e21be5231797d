// Peak and bottom envelope followers and the per-word defect condition.
// The envelopes move towards each word's largest and smallest sample with the attack or
// decay gain, and the dropout and bright flags rise at their levels and fall only past
// their hysteresis bands. Beside them a word test judges every sample against a slow
// reference, for defects too short for the envelopes. A noise gate holds its hits back
// while near misses, which noise gives and clean data or a defect does not, come too often.

`include "sw_assert.svh"

module sw_defect_env
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         soft_rst_i,
    input  logic         in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // valid arrives gated, defect flags are not used
    input  bit_word_t    bit_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  defect_mode_t mode_i,
    output defect_cond_t cond_o,
    output sample_t      mid_o
);

  localparam int DIFF_W = ENV_W + 1;
  localparam int AMP_W = ENV_W + 1;
  localparam int RELEASE_W = AMP_W + 1;
  localparam logic signed [ENV_W-1:0] PEAK_RESET = ENV_W'((2 ** (SAMPLE_W - 1) - 1) << ENV_FRAC);
  localparam logic signed [ENV_W-1:0] BOTTOM_RESET = ENV_W'(-(2 ** (SAMPLE_W - 1)) << ENV_FRAC);
  localparam int TEST_W = ENV_W + 3;
  localparam int JUMP_W = SAMPLE_W + 2;
  localparam int PREVIOUS_LANES = 2;

  typedef logic signed [ENV_W-1:0] env_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TEST_W-1:0] test_t;
  typedef logic signed [JUMP_W-1:0] jump_t;

  // Extremes stage
  logic extreme_valid_q;
  bit_index_t extreme_index_q;
  sample_t largest_q;
  sample_t smallest_q;
  sample_t [LANES-1:0] samples_q;
  logic extreme_fresh_q;
  defect_mode_t extreme_mode_q;

  // Word test: reference, hit, and what the next word needs of this one
  env_t reference_q;
  env_t reference_d;
  logic hit;
  logic hit_q;
  logic miss;
  logic miss_q;
  logic settled;
  logic low;
  logic high;
  logic [LANES-1:0] quiet;
  logic [LANES-1:0] near;
  logic [LANES-1:0] close;
  logic [LANES-1:0] low_lying;
  logic previous_seen_q;
  logic previous_quiet_q;
  logic previous_close_q;
  logic [PREVIOUS_LANES-1:0] previous_near_q;
  logic [PREVIOUS_LANES-1:0] previous_low_lying_q;
  sample_t [PREVIOUS_LANES-1:0] previous_samples_q;
  logic previous_low_q;
  logic previous_high_q;

  // Noise gate
  logic [GATE_W-1:0] gate_q;
  logic [GATE_W-1:0] gate_d;
  logic armed_q;
  logic armed_d;
  logic last_hit_q;
  logic short_d;

  // Envelope stage
  logic env_valid_q;
  bit_index_t env_index_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the shifts are used up in this stage
  defect_mode_t env_mode_q;
  /* verilator lint_on UNUSEDSIGNAL */
  env_t peak_q;
  env_t bottom_q;
  env_t peak_d;
  env_t bottom_d;

  // Mid-points after the last two envelope updates
  sample_t mid_q;
  sample_t mid_prev_q;
  sample_t mid_d;

  // Flags of the last word, for the hysteresis
  logic dropout_q;
  logic bright_q;
  logic dropout_d;
  logic bright_d;

  defect_cond_t cond_d;
  defect_cond_t cond_q;

  sample_t largest;
  sample_t smallest;

  // Word extremes
  always_comb begin
    largest  = bit_word_i.sample[0];
    smallest = bit_word_i.sample[0];
    for (int lane = 1; lane < LANES; lane++) begin
      if (bit_word_i.sample[lane] > largest) largest = bit_word_i.sample[lane];
      if (bit_word_i.sample[lane] < smallest) smallest = bit_word_i.sample[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extreme_valid_q <= 1'b0;
      extreme_index_q <= '0;
      largest_q <= '0;
      smallest_q <= '0;
      samples_q <= '0;
      extreme_fresh_q <= 1'b0;
      extreme_mode_q <= '0;
    end else if (soft_rst_i) begin
      extreme_valid_q <= 1'b0;
      extreme_index_q <= '0;
      largest_q <= '0;
      smallest_q <= '0;
      samples_q <= '0;
      extreme_fresh_q <= 1'b0;
      extreme_mode_q <= '0;
    end else begin
      extreme_valid_q <= in_valid_i;
      if (in_valid_i) begin
        extreme_index_q <= bit_word_i.index;
        largest_q <= largest;
        smallest_q <= smallest;
        samples_q <= bit_word_i.sample;
        extreme_fresh_q <= |bit_word_i.fresh;
        extreme_mode_q <= mode_i;
      end
    end
  end

  // Envelope step
  function automatic env_t follow(env_t envelope, sample_t target, logic outward_when_above,
                                  logic [SHIFT_W-1:0] attack, logic [SHIFT_W-1:0] decay);
    diff_t difference;
    diff_t step;
    logic  outward;
    difference = (diff_t'(target) <<< ENV_FRAC) - diff_t'(envelope);
    outward = outward_when_above ? (difference > 0) : (difference < 0);
    step = difference >>> (outward ? attack : decay);
    return env_t'(diff_t'(envelope) + step);
  endfunction

  always_comb begin
    peak_d =
        follow(peak_q, largest_q, 1'b1, extreme_mode_q.attack_shift, extreme_mode_q.decay_shift);
    bottom_d =
        follow(bottom_q, smallest_q, 1'b0, extreme_mode_q.attack_shift, extreme_mode_q.decay_shift);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_valid_q <= 1'b0;
      env_index_q <= '0;
      env_mode_q <= '0;
      peak_q <= PEAK_RESET;
      bottom_q <= BOTTOM_RESET;
    end else if (soft_rst_i) begin
      env_valid_q <= 1'b0;
      env_index_q <= '0;
      env_mode_q <= '0;
      peak_q <= PEAK_RESET;
      bottom_q <= BOTTOM_RESET;
    end else begin
      env_valid_q <= extreme_valid_q;
      if (extreme_valid_q) begin
        env_index_q <= extreme_index_q;
        env_mode_q <= extreme_mode_q;
        peak_q <= peak_d;
        bottom_q <= bottom_d;
      end
    end
  end

  // Sample flags against the reference
  test_t quiet_limit;
  test_t near_limit;
  test_t miss_limit;
  test_t lying_limit;
  test_t lift_limit;
  test_t low_limit;
  test_t high_limit;
  jump_t jump_limit;
  logic [LANES-1:0] above;
  logic [LANES-1:0] deep;
  logic [LANES-1:0] jump;
  sample_t [LANES+PREVIOUS_LANES-1:0] run_samples;
  logic [LANES:0] flat_step;

  always_comb begin
    test_t quiet_units;
    quiet_units = test_t'({1'b0, extreme_mode_q.dropout_level}) - test_t'(QUIET_BASE);
    quiet_limit = quiet_units <<< ENV_FRAC;
    miss_limit = (quiet_units + (quiet_units >>> 2) - test_t'(MISS_OFFSET)) <<< ENV_FRAC;
    near_limit = (quiet_units + test_t'(NEAR_MARGIN)) <<< ENV_FRAC;
    lying_limit = (quiet_units + test_t'(FLAT_MARGIN)) <<< ENV_FRAC;
    lift_limit = (test_t'(extreme_mode_q.bright_level) + test_t'(LIFT_MARGIN)) <<< ENV_FRAC;
    low_limit = (test_t'(extreme_mode_q.bright_level) + test_t'({1'b0, extreme_mode_q.bright_hyst}))
        <<< ENV_FRAC;
    high_limit = (test_t'(extreme_mode_q.bright_level) + test_t'(PEAK_MARGIN)) <<< ENV_FRAC;
    jump_limit = jump_t'(extreme_mode_q.bright_level) + jump_t'(LIFT_MARGIN);
  end

  // A band |e| < limit is taken as two compares, and a limit of 0 or less is empty
  always_comb begin
    test_t error;
    for (int lane = 0; lane < LANES; lane++) begin
      error = (test_t'(samples_q[lane]) <<< ENV_FRAC) - test_t'(reference_q);
      quiet[lane] = (error < quiet_limit) && (error > -quiet_limit);
      near[lane] = (error < near_limit) && (error > -near_limit);
      close[lane] = (error < miss_limit) && (error > -miss_limit);
      low_lying[lane] = (error < lying_limit) && (error > -lying_limit);
      above[lane] = error > lift_limit;
      deep[lane] = error < -lift_limit;
    end
  end

  // Steps between neighbours from x-2 to x3, each taken once for the flat runs and the jumps.
  // Step k runs into sample k - 1, so steps 1 to 4 end on lanes 0 to 3.
  assign run_samples = {samples_q, previous_samples_q};

  always_comb begin
    jump_t step;
    for (int position = 0; position <= LANES; position++) begin
      step = jump_t'(run_samples[position+1]) - jump_t'(run_samples[position]);
      flat_step[position] = (step < jump_t'(FLAT_STEP)) && (step > -jump_t'(FLAT_STEP));
      if (position > 0) jump[position-1] = (step > jump_limit) || (step < -jump_limit);
    end
    jump[0] = jump[0] && previous_seen_q;
  end

  // Word flags, runs counted across the boundary with the word before. A word with a fresh
  // lane may hold samples built from zero history, so it is not judged.
  assign settled = !extreme_fresh_q;

  always_comb begin
    logic [LANES:0] quiet_run;
    logic [LANES+1:0] near_run;
    logic [LANES+1:0] lying_run;
    logic [LANES:0] close_run;
    logic testing;
    logic close_pair;
    logic quiet_word;
    logic lifted_word;
    logic lifted_pair;
    test_t top;
    test_t bottom;
    top = (test_t'(largest_q) <<< ENV_FRAC) - test_t'(reference_q);
    bottom = (test_t'(smallest_q) <<< ENV_FRAC) - test_t'(reference_q);
    low = bottom > low_limit;
    high = top > high_limit;
    quiet_run = {quiet, previous_quiet_q};
    near_run = {near, previous_near_q};
    lying_run = {low_lying, previous_low_lying_q};
    close_run = {close, previous_close_q};
    testing = (extreme_mode_q.dropout_level > SAMPLE_W'(QUIET_BASE));
    close_pair = testing && (|(close_run[LANES:1] & close_run[LANES-1:0]));
    quiet_word = testing &&
        ((|(quiet_run[LANES:1] & quiet_run[LANES-1:0])) ||
         (|(near_run[LANES+1:2] & near_run[LANES:1] & near_run[LANES-1:0])) ||
         (|(lying_run[LANES+1:2] & lying_run[LANES:1] & lying_run[LANES-1:0] &
            flat_step[LANES:1] & flat_step[LANES-1:0])));
    lifted_word = (extreme_mode_q.bright_level != '0) && ((|above) || (|jump));
    lifted_pair = (extreme_mode_q.bright_level != '0) && low && previous_low_q &&
        (high || previous_high_q);
    hit = settled && (quiet_word || lifted_word || lifted_pair);
    miss = settled && (close_pair || ((extreme_mode_q.bright_level != '0) && (|deep))) && !hit;
  end

  // The reference steps towards the mid-point of the envelopes before this word. It holds
  // while those envelopes stand past a defect level, because a long bright defect would
  // otherwise drag it up and the clean samples after the defect would sit near it.
  logic reference_hold;

  always_comb begin
    logic signed [ENV_W:0] middle;
    logic signed [ENV_W:0] spread;
    logic signed [ENV_W:0] dropout_limit;
    env_t bright_limit;
    diff_t offset;
    middle = ((ENV_W + 1)'(peak_q) + (ENV_W + 1)'(bottom_q)) >>> 1;
    offset = (diff_t'(middle) - diff_t'(reference_q)) >>> REFERENCE_SHIFT;

    spread = (ENV_W + 1)'(peak_q) - (ENV_W + 1)'(bottom_q);
    dropout_limit = (ENV_W + 1)'({1'b0, extreme_mode_q.dropout_level, ENV_FRAC'(0)});
    bright_limit = env_t'(extreme_mode_q.bright_level) <<< ENV_FRAC;
    reference_hold = ((extreme_mode_q.dropout_level != '0) && (spread < dropout_limit)) ||
        ((extreme_mode_q.bright_level != '0) && (bottom_q > bright_limit));

    reference_d = reference_hold ? reference_q : env_t'(diff_t'(reference_q) + offset);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
      hit_q <= 1'b0;
      miss_q <= 1'b0;
      previous_seen_q <= 1'b0;
      previous_quiet_q <= 1'b0;
      previous_close_q <= 1'b0;
      previous_near_q <= '0;
      previous_low_lying_q <= '0;
      previous_samples_q <= '0;
      previous_low_q <= 1'b0;
      previous_high_q <= 1'b0;
    end else if (soft_rst_i) begin
      reference_q <= '0;
      hit_q <= 1'b0;
      miss_q <= 1'b0;
      previous_seen_q <= 1'b0;
      previous_quiet_q <= 1'b0;
      previous_close_q <= 1'b0;
      previous_near_q <= '0;
      previous_low_lying_q <= '0;
      previous_samples_q <= '0;
      previous_low_q <= 1'b0;
      previous_high_q <= 1'b0;
    end else if (extreme_valid_q) begin
      reference_q <= reference_d;
      hit_q <= hit;
      miss_q <= miss;
      // A fresh word leads no run, so the next word is judged like a first word
      if (settled) begin
        previous_seen_q <= 1'b1;
        previous_quiet_q <= quiet[LANES-1];
        previous_close_q <= close[LANES-1];
        previous_near_q <= near[LANES-1:LANES-PREVIOUS_LANES];
        previous_low_lying_q <= low_lying[LANES-1:LANES-PREVIOUS_LANES];
        previous_samples_q <= samples_q[LANES-1:LANES-PREVIOUS_LANES];
        previous_low_q <= low;
        previous_high_q <= high;
      end else begin
        previous_seen_q <= 1'b0;
        previous_quiet_q <= 1'b0;
        previous_close_q <= 1'b0;
        previous_near_q <= '0;
        previous_low_lying_q <= '0;
        previous_samples_q <= '0;
        previous_low_q <= 1'b0;
        previous_high_q <= 1'b0;
      end
    end
  end

  // Envelope mid-point, rounded half up
  always_comb begin
    logic signed [ENV_W:0] sum;
    sum   = (ENV_W + 1)'(peak_d) + (ENV_W + 1)'(bottom_d) + (ENV_W + 1)'(1 << ENV_FRAC);
    mid_d = sample_t'(sum >>> (ENV_FRAC + 1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= '0;
      mid_prev_q <= '0;
    end else if (soft_rst_i) begin
      mid_q <= '0;
      mid_prev_q <= '0;
    end else if (extreme_valid_q) begin
      mid_q <= mid_d;
      mid_prev_q <= mid_q;
    end
  end

  // While a word waits in the extremes stage the envelopes still hold the one before it, so
  // either register holds the mid-point after the next-to-last word accepted.
  assign mid_o = extreme_valid_q ? mid_q : mid_prev_q;

  // Noise gate, stepped with the word in the condition stage. A near miss is counted one
  // word late, once neither word beside it is a hit, so the edges of a defect never count.
  always_comb begin
    logic gate_event;
    gate_event = armed_q && !hit_q;
    gate_d = gate_q - (gate_q >> GATE_SHIFT) + (gate_event ? GATE_W'(GATE_EVENT) : '0);
    armed_d = miss_q && !last_hit_q;
    short_d = hit_q && (gate_q < GATE_W'(GATE_LIMIT));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= '0;
      armed_q <= 1'b0;
      last_hit_q <= 1'b0;
    end else if (soft_rst_i) begin
      gate_q <= '0;
      armed_q <= 1'b0;
      last_hit_q <= 1'b0;
    end else if (env_valid_q) begin
      gate_q <= gate_d;
      armed_q <= armed_d;
      last_hit_q <= hit_q;
    end
  end

  // Defect condition
  logic signed [AMP_W-1:0] amplitude;
  logic signed [RELEASE_W-1:0] dropout_release;
  logic signed [RELEASE_W-1:0] bright_release;

  always_comb begin
    logic signed [AMP_W-1:0] dropout_limit;
    env_t bright_limit;
    logic [SAMPLE_W:0] dropout_end;
    logic signed [SAMPLE_W+1:0] bright_end;
    amplitude = AMP_W'(peak_q) - AMP_W'(bottom_q);
    dropout_limit = AMP_W'({1'b0, env_mode_q.dropout_level, ENV_FRAC'(0)});
    bright_limit = env_t'(env_mode_q.bright_level) <<< ENV_FRAC;
    dropout_end = (SAMPLE_W + 1)'(env_mode_q.dropout_level) +
        (SAMPLE_W + 1)'(env_mode_q.dropout_hyst);
    bright_end = (SAMPLE_W + 2)'(env_mode_q.bright_level) -
        $signed((SAMPLE_W + 2)'(env_mode_q.bright_hyst));
    dropout_release = RELEASE_W'({1'b0, dropout_end, ENV_FRAC'(0)});
    bright_release = RELEASE_W'(bright_end) <<< ENV_FRAC;
    dropout_d = (env_mode_q.dropout_level != '0) &&
        ((amplitude < dropout_limit) || (dropout_q && (RELEASE_W'(amplitude) < dropout_release)));
    bright_d = (env_mode_q.bright_level != '0) &&
        ((bottom_q > bright_limit) || (bright_q && (RELEASE_W'(bottom_q) > bright_release)));
    cond_d.valid = env_valid_q;
    cond_d.index = env_index_q;
    cond_d.defective = dropout_d || bright_d || short_d;
    cond_d.pre_guard = env_mode_q.pre_guard;
    cond_d.post_guard = env_mode_q.post_guard;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropout_q <= 1'b0;
      bright_q  <= 1'b0;
    end else if (soft_rst_i) begin
      dropout_q <= 1'b0;
      bright_q  <= 1'b0;
    end else if (env_valid_q) begin
      dropout_q <= dropout_d;
      bright_q  <= bright_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_q <= '0;
    end else if (soft_rst_i) begin
      cond_q <= '0;
    end else begin
      cond_q <= cond_d;
    end
  end

  assign cond_o = cond_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  // Envelopes stay inside the sample range
  `SW_ASSERT(peak_in_range, peak_q <= PEAK_RESET && peak_q >= BOTTOM_RESET)
  `SW_ASSERT(bottom_in_range, bottom_q <= PEAK_RESET && bottom_q >= BOTTOM_RESET)
  // An envelope moves towards the word's extreme and never passes it
  env_t largest_env;
  env_t smallest_env;

  assign largest_env  = env_t'(largest_q) <<< ENV_FRAC;
  assign smallest_env = env_t'(smallest_q) <<< ENV_FRAC;

  `SW_ASSERT(
      peak_between,
      !extreme_valid_q || (peak_d >= peak_q && peak_d <= largest_env) || (peak_d <= peak_q && peak_d >= largest_env))
  `SW_ASSERT(
      bottom_between,
      !extreme_valid_q || (bottom_d >= bottom_q && bottom_d <= smallest_env) || (bottom_d <= bottom_q && bottom_d >= smallest_env))
  // A flag falls only outside its hysteresis band
  `SW_ASSERT(
      dropout_holds_in_band,
      !(env_valid_q && dropout_q && !dropout_d) || env_mode_q.dropout_level == '0 || RELEASE_W'(amplitude) >= dropout_release)
  `SW_ASSERT(
      bright_holds_in_band,
      !(env_valid_q && bright_q && !bright_d) || env_mode_q.bright_level == '0 || RELEASE_W'(bottom_q) <= bright_release)
  // G never exceeds GATE_EVENT << GATE_SHIFT, the fixed point of the leak
  `SW_ASSERT(gate_bounded, 32'(gate_q) <= 32'(GATE_MAX))
  // The reference holds on a word whose envelopes before it stand past a defect level
  logic reference_frozen;

  assign reference_frozen = extreme_valid_q && !soft_rst_i &&
      ((extreme_mode_q.dropout_level != '0 &&
        int'(peak_q) - int'(bottom_q) < int'(extreme_mode_q.dropout_level) * 256) ||
       (extreme_mode_q.bright_level != '0 &&
        int'(bottom_q) > int'(extreme_mode_q.bright_level) * 256));

  `SW_ASSERT(reference_held, !$past(reference_frozen) || reference_q == $past(reference_q))
  `SW_ASSERT_KNOWN(cond_valid_known, cond_q.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
