// Dropout and bright flags of the envelope followers, the word test and its noise gate
// against the page's rule, written again in 32-bit arithmetic, and no hit or near miss from
// a word with a fresh lane

module defect_hyst_prop
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input logic         clk_i,
    input logic         soft_rst_i,
    input logic         in_valid_i,
    input bit_word_t    bit_word_i,
    input defect_mode_t mode_i
);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  defect_cond_t cond;
  sample_t mid;

  sw_defect_env dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(soft_rst_i),
      .in_valid_i(in_valid_i),
      .bit_word_i(bit_word_i),
      .mode_i    (mode_i),
      .cond_o    (cond),
      .mid_o     (mid)
  );

  // Flags of the last word, and what the next condition word must show
  logic dropout_q;
  logic bright_q;
  logic expect_valid_q;
  logic expect_defective_q;
  logic hold_q;

  // Page rule on the envelopes of the word in the envelope stage
  int   amplitude;
  int   bottom;
  int   dropout_level;
  int   dropout_end;
  int   bright_level;
  int   bright_end;
  logic dropout_now;
  logic bright_now;
  logic dropout_band;
  logic bright_band;

  // Word test on the word in the extremes stage, and the history it needs
  int   reference_q;
  logic hit_now;
  logic hit_q;
  logic miss_now;
  logic miss_q;
  logic word_fresh_q;
  logic hit_fresh_q;
  logic cond_fresh_q;
  logic low_now;
  logic high_now;
  logic [LANES-1:0] quiet_now;
  logic [LANES-1:0] near_now;
  logic [LANES-1:0] close_now;
  logic previous_close_q;
  logic [LANES-1:0] lying_now;
  logic previous_seen_q;
  logic previous_quiet_q;
  logic [1:0] previous_near_q;
  logic [1:0] previous_lying_q;
  int   previous_lane2_q;
  int   previous_lane3_q;
  logic previous_low_q;
  logic previous_high_q;
  logic reference_hold;

  // Noise gate on the word in the envelope stage, and the words it has judged since reset
  int   gate_q;
  logic armed_q;
  logic last_hit_q;
  logic short_now;

  always_comb begin
    int   level;
    int   bright;
    int   quiet_band;
    int   error;
    int   value;
    int   earlier;
    logic lifted_sample;
    logic deep_sample;
    logic jump_seen;
    logic quiet_pair;
    logic close_pair;
    logic near_triple;
    logic flat_triple;
    int   run[6];
    logic [5:0] run_lying;
    logic quiet_word;
    logic lifted_word;
    logic lifted_pair;
    level = int'(dut.extreme_mode_q.dropout_level);
    bright = int'(dut.extreme_mode_q.bright_level);
    quiet_band = level - 128;
    lifted_sample = 1'b0;
    deep_sample = 1'b0;
    jump_seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      value = int'(dut.samples_q[lane]);
      error = value * 256 - reference_q;
      quiet_now[lane] = ((error < 0) ? -error : error) < quiet_band * 256;
      close_now[lane] = ((error < 0) ? -error : error) < (quiet_band + (quiet_band >>> 2) - 2) * 256;
      near_now[lane] = ((error < 0) ? -error : error) < (quiet_band + 8) * 256;
      lying_now[lane] = ((error < 0) ? -error : error) < (quiet_band + 40) * 256;
      if (error > (bright + 256) * 256) lifted_sample = 1'b1;
      if (error < -(bright + 256) * 256) deep_sample = 1'b1;
      earlier = (lane == 0) ? previous_lane3_q : int'(dut.samples_q[lane-1]);
      if ((lane != 0 || previous_seen_q) &&
          ((value - earlier < 0) ? earlier - value : value - earlier) > bright + 256)
        jump_seen = 1'b1;
    end
    quiet_pair = (previous_quiet_q && quiet_now[0]) || (quiet_now[0] && quiet_now[1]) ||
        (quiet_now[1] && quiet_now[2]) || (quiet_now[2] && quiet_now[3]);
    close_pair = (previous_close_q && close_now[0]) || (close_now[0] && close_now[1]) ||
        (close_now[1] && close_now[2]) || (close_now[2] && close_now[3]);
    near_triple = (previous_near_q[0] && previous_near_q[1] && near_now[0]) ||
        (previous_near_q[1] && near_now[0] && near_now[1]) ||
        (near_now[0] && near_now[1] && near_now[2]) || (near_now[1] && near_now[2] && near_now[3]);
    // x-2 to x3 in order, for the flat run
    run[0] = previous_lane2_q;
    run[1] = previous_lane3_q;
    run_lying[1:0] = previous_lying_q;
    for (int lane = 0; lane < LANES; lane++) begin
      run[lane+2] = int'(dut.samples_q[lane]);
      run_lying[lane+2] = lying_now[lane];
    end
    flat_triple = 1'b0;
    for (int last = 2; last < 6; last++) begin
      if (run_lying[last] && run_lying[last-1] && run_lying[last-2] &&
          ((run[last] - run[last-1] < 0) ? run[last-1] - run[last] : run[last] - run[last-1]) < 16 &&
          ((run[last-1] - run[last-2] < 0) ? run[last-2] - run[last-1] : run[last-1] - run[last-2]) < 16)
        flat_triple = 1'b1;
    end
    quiet_word = level > 128 && (quiet_pair || near_triple || flat_triple);
    low_now = int'(dut.smallest_q) * 256 - reference_q >
        (bright + int'(dut.extreme_mode_q.bright_hyst)) * 256;
    high_now = int'(dut.largest_q) * 256 - reference_q > (bright + 224) * 256;
    lifted_word = bright != 0 && (lifted_sample || jump_seen);
    lifted_pair = bright != 0 && low_now && previous_low_q && (high_now || previous_high_q);
    hit_now = !word_fresh_q && (quiet_word || lifted_word || lifted_pair);
    miss_now = !word_fresh_q && ((level > 128 && close_pair) || (bright != 0 && deep_sample)) &&
        !hit_now;
    short_now = hit_q && gate_q < 1536;
    reference_hold = (level != 0 && int'(dut.peak_q) - int'(dut.bottom_q) < level * 256) ||
        (bright != 0 && int'(dut.bottom_q) > bright * 256);
  end

  // Fresh flag of the word in each stage
  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      word_fresh_q <= 1'b0;
      hit_fresh_q  <= 1'b0;
      cond_fresh_q <= 1'b0;
    end else begin
      if (in_valid_i) word_fresh_q <= |bit_word_i.fresh;
      if (dut.extreme_valid_q) hit_fresh_q <= word_fresh_q;
      if (dut.env_valid_q) cond_fresh_q <= hit_fresh_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      reference_q <= 0;
      hit_q <= 1'b0;
      miss_q <= 1'b0;
      previous_seen_q <= 1'b0;
      previous_quiet_q <= 1'b0;
      previous_close_q <= 1'b0;
      previous_near_q <= 2'b00;
      previous_lying_q <= 2'b00;
      previous_lane2_q <= 0;
      previous_lane3_q <= 0;
      previous_low_q <= 1'b0;
      previous_high_q <= 1'b0;
    end else if (dut.extreme_valid_q) begin
      if (!reference_hold)
        reference_q <= reference_q +
            ((((int'(dut.peak_q) + int'(dut.bottom_q)) >>> 1) - reference_q) >>> 6);
      hit_q <= hit_now;
      miss_q <= miss_now;
      // The word after a fresh one has no word before
      previous_seen_q <= !word_fresh_q;
      previous_quiet_q <= !word_fresh_q && quiet_now[3];
      previous_close_q <= !word_fresh_q && close_now[3];
      previous_near_q <= word_fresh_q ? 2'b00 : near_now[3:2];
      previous_lying_q <= word_fresh_q ? 2'b00 : lying_now[3:2];
      previous_lane2_q <= word_fresh_q ? 0 : int'(dut.samples_q[2]);
      previous_lane3_q <= word_fresh_q ? 0 : int'(dut.samples_q[3]);
      previous_low_q <= !word_fresh_q && low_now;
      previous_high_q <= !word_fresh_q && high_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      gate_q <= 0;
      armed_q <= 1'b0;
      last_hit_q <= 1'b0;
    end else if (dut.env_valid_q) begin
      gate_q <= gate_q - (gate_q >>> 9) + ((armed_q && !hit_q) ? 1024 : 0);
      armed_q <= miss_q && !last_hit_q;
      last_hit_q <= hit_q;
    end
  end

  always_comb begin
    amplitude = int'(dut.peak_q) - int'(dut.bottom_q);
    bottom = int'(dut.bottom_q);
    dropout_level = int'(dut.env_mode_q.dropout_level);
    dropout_end = dropout_level + int'(dut.env_mode_q.dropout_hyst);
    bright_level = int'(dut.env_mode_q.bright_level);
    bright_end = bright_level - int'(dut.env_mode_q.bright_hyst);
    dropout_band = dropout_level != 0 && amplitude < dropout_end * 256;
    bright_band = bright_level != 0 && bottom > bright_end * 256;
    dropout_now = dropout_level != 0 && (amplitude < dropout_level * 256 || (dropout_q && dropout_band));
    bright_now = bright_level != 0 && (bottom > bright_level * 256 || (bright_q && bright_band));
  end

  // Next condition word
  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      dropout_q <= 1'b0;
      bright_q <= 1'b0;
      expect_valid_q <= 1'b0;
      expect_defective_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      expect_valid_q <= dut.env_valid_q;
      if (dut.env_valid_q) begin
        dropout_q <= dropout_now;
        bright_q <= bright_now;
        expect_defective_q <= dropout_now || bright_now || short_now;
        hold_q <= (dropout_q && dropout_band) || (bright_q && bright_band);
      end
    end
  end

  always_comb begin
    if (rst_n && start_q == 2'd2 && !soft_rst_i) begin
      // the flags follow the rule word by word
      assert (dut.dropout_q == dropout_q);
      assert (int'(dut.reference_q) == reference_q);
      assert (dut.hit_q == hit_q);
      assert (dut.previous_seen_q == previous_seen_q);
      assert (dut.previous_quiet_q == previous_quiet_q && dut.previous_near_q == previous_near_q);
      assert (dut.previous_close_q == previous_close_q);
      assert (dut.previous_low_lying_q == previous_lying_q);
      assert (int'(dut.previous_samples_q[0]) == previous_lane2_q &&
              int'(dut.previous_samples_q[1]) == previous_lane3_q);
      assert (dut.previous_low_q == previous_low_q && dut.previous_high_q == previous_high_q);
      assert (dut.miss_q == miss_q && dut.extreme_fresh_q == word_fresh_q);
      assert (int'(dut.gate_q) == gate_q && dut.armed_q == armed_q && dut.last_hit_q == last_hit_q);
      // G <= 2^19 is inductive, so G never wraps in its 20 bits
      assert (gate_q >= 0 && gate_q <= 524288);
      // a word with a fresh lane is no hit and no near miss, and the word test flags none
      assert (!(hit_q || miss_q) || !hit_fresh_q);
      assert (!(cond.valid && cond_fresh_q) || !cond.defective || dropout_q || bright_q);
      assert (dut.bright_q == bright_q);
      assert (cond.valid == expect_valid_q);
      assert (!cond.valid || cond.defective == expect_defective_q);
      // a raised flag does not fall while its envelope is inside the band
      assert (!(cond.valid && hold_q) || cond.defective);
    end
  end

endmodule
