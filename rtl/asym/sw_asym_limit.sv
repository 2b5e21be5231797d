// Limit equalizer with taps (-K, K, 1, K, -K) whose neighbouring taps see clipped samples.
// The unit holds one word back, because lanes 2 and 3 need the first two bits of the next
// word. When that word arrives the held word is summed, and one clock later the taps on the
// next word are added and the product is rounded, added to the sample and saturated.

`include "sw_assert.svh"

module sw_asym_limit
  import sw_pkg::*;
  import sw_asym_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        soft_rst_i,
    input  logic        in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // valid arrives gated as in_valid_i
    input  bit_word_t   word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  limit_mode_t mode_i,
    output bit_word_t   corrected_o,
    output bit_word_t   limited_o
);

  localparam int WINDOW = LANES + 4;
  localparam int CLIP_W = SAMPLE_W + 2;
  localparam int ROUND_W = PRODUCT_W + 1;
  localparam int OUT_W = SAMPLE_W + 3;
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;
  localparam int SAMPLE_MIN = -(2 ** (SAMPLE_W - 1));

  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Held word with its clipped samples, and the last two clipped samples before it
  logic held_valid_q;
  bit_word_t held_word_q;
  boost_mode_t held_mode_q;
  sample_t [LANES-1:0] held_clip_q;
  sample_t [1:0] prev_clip_q;

  sample_t [LANES-1:0] new_clip;
  sample_t [WINDOW-1:0] clip;
  sample_t [WINDOW-1:0] late_clip;

  // Sum stage
  logic sum_valid_q;
  bit_word_t sum_word_q;
  boost_mode_t sum_mode_q;
  tap_sum_t [LANES-1:0] sum_q;
  tap_sum_t [LANES-1:0] sum_d;
  tap_sum_t [LANES-1:0] tap_sum;

  // Output stage
  bit_word_t corrected_q;
  bit_word_t corrected_d;
  bit_word_t limited_q;
  bit_word_t limited_d;

  function automatic sample_t clip_sample(sample_t x, logic [SAMPLE_W-1:0] level);
    logic signed [CLIP_W-1:0] wide;
    logic signed [CLIP_W-1:0] high;
    wide = CLIP_W'(x);
    high = CLIP_W'({1'b0, level});
    if (wide > high) return sample_t'(high);
    if (wide < -high) return sample_t'(-high);
    return x;
  endfunction

  // Clip the arriving word with its own level
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      new_clip[lane] = clip_sample(word_i.sample[lane], mode_i.limit_level);
    end
  end

  // Bits n - 2 to n + 2 around every lane of the held word, without the next word's bits.
  // Those are added in the next clock from held_clip_q, so the clip of the arriving word
  // ends in a register and does not run on into the tap sum.
  always_comb begin
    clip = {sample_t'(0), sample_t'(0), held_clip_q, prev_clip_q};
    for (int lane = 0; lane < LANES; lane++) begin
      sum_d[lane] = tap_sum_t'(clip[lane+1]) + tap_sum_t'(clip[lane+3]) -
          tap_sum_t'(clip[lane]) - tap_sum_t'(clip[lane+4]);
    end
  end

  // Taps on the first two bits of the next word, now held
  always_comb begin
    late_clip = '0;
    late_clip[WINDOW-1:WINDOW-2] = held_clip_q[1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      tap_sum[lane] = sum_q[lane] + tap_sum_t'(late_clip[lane+1]) + tap_sum_t'(late_clip[lane+3])
          - tap_sum_t'(late_clip[lane]) - tap_sum_t'(late_clip[lane+4]);
    end
  end

  // Held word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_word_q  <= '0;
      held_mode_q  <= '0;
      held_clip_q  <= '0;
      prev_clip_q  <= '0;
    end else if (soft_rst_i) begin
      held_valid_q <= 1'b0;
      held_word_q  <= '0;
      held_mode_q  <= '0;
      held_clip_q  <= '0;
      prev_clip_q  <= '0;
    end else if (in_valid_i) begin
      held_valid_q <= 1'b1;
      held_word_q  <= word_i;
      held_mode_q  <= mode_i.filter;
      held_clip_q  <= new_clip;
      prev_clip_q  <= held_clip_q[LANES-1:LANES-2];
    end
  end

  // Sum stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_word_q <= '0;
      sum_mode_q <= '0;
      sum_q <= '0;
    end else if (soft_rst_i) begin
      sum_valid_q <= 1'b0;
      sum_word_q <= '0;
      sum_mode_q <= '0;
      sum_q <= '0;
    end else begin
      sum_valid_q <= in_valid_i && held_valid_q;
      sum_word_q <= held_word_q;
      sum_mode_q <= held_mode_q;
      sum_q <= sum_d;
    end
  end

  // Boost, rounding and saturation
  always_comb begin
    corrected_d = sum_word_q;
    corrected_d.valid = sum_valid_q;
    limited_d = sum_word_q;
    limited_d.valid = sum_valid_q;
    for (int lane = 0; lane < LANES; lane++) begin
      product_t product;
      /* verilator lint_off UNUSEDSIGNAL */  // the rounded boost fits OUT_W bits
      logic signed [ROUND_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [OUT_W-1:0] boosted;
      product = product_t'(tap_sum[lane]) * product_t'(sum_mode_q.boost);
      rounded = (ROUND_W'(product) + ROUND_W'(1 << (BOOST_FRAC - 1))) >>> BOOST_FRAC;
      boosted = OUT_W'(sum_word_q.sample[lane]) + OUT_W'(rounded);
      if (sum_mode_q.bypass) limited_d.sample[lane] = sum_word_q.sample[lane];
      else if (boosted > OUT_W'(SAMPLE_MAX)) limited_d.sample[lane] = sample_t'(SAMPLE_MAX);
      else if (boosted < OUT_W'(SAMPLE_MIN)) limited_d.sample[lane] = sample_t'(SAMPLE_MIN);
      else limited_d.sample[lane] = boosted[SAMPLE_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
      limited_q   <= '0;
    end else if (soft_rst_i) begin
      corrected_q <= '0;
      limited_q   <= '0;
    end else begin
      corrected_q <= corrected_d;
      limited_q   <= limited_d;
    end
  end

  assign corrected_o = corrected_q;
  assign limited_o   = limited_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(
      outputs_in_step,
      corrected_o.valid == limited_o.valid && (!corrected_o.valid || (corrected_o.index == limited_o.index && corrected_o.tag == limited_o.tag)))
  `SW_ASSERT(zero_boost_passes, !$past(sum_valid_q && sum_mode_q.boost == '0 && !soft_rst_i)
             || limited_o.sample == corrected_o.sample)
  `SW_ASSERT_KNOWN(limited_valid_known, limited_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
