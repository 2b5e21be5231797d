// Mid-points, raw decisions and RLL rule A.
// The slicer holds one word back: when word k + 1 arrives it has the samples that the
// mid-point of lane 3 and the rule-A pair across the word boundary need, so it slices
// word k and registers it. Rule A is a four-step priority chain in index order, carried
// across words by the flip state of the last pair.

`include "sw_assert.svh"

module sw_detect_slicer
  import sw_pkg::*;
  import sw_detect_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     soft_rst_i,
    input  logic                     in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // valid arrives gated as in_valid_i
    input  bit_word_t                bit_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bit_mode_t    [LANES-1:0] mode_i,
    output sliced_word_t             sliced_o
);

  localparam int WINDOW = 2 * LANES;
  localparam int DIFF_W = SAMPLE_W + 1;

  // Held word
  logic held_valid_q;
  bit_index_t held_index_q;
  sample_t [LANES-1:0] held_sample_q;
  bit_mode_t [LANES-1:0] held_mode_q;
  lane_mask_t held_defect_q;
  switch_tag_t held_tag_q;
  logic pair_flip_q;

  sample_t [LANES-1:0] new_sample;
  sample_t [WINDOW-1:0] sample;
  bit_mode_t [LANES:0] mode;
  sample_t [LANES:0] midpoint;
  sample_t [LANES:0] value;
  logic [LANES:0] raw;
  logic [LANES-1:0] qualifies;
  logic [LANES:0] pair_flip;
  sliced_word_t sliced_d;
  sliced_word_t sliced_q;

  function automatic sample_t mid(sample_t a, sample_t b);
    /* verilator lint_off UNUSEDSIGNAL */  // the dropped LSB is the floor of the halving
    logic signed [DIFF_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = DIFF_W'(a) + DIFF_W'(b);
    return sum[DIFF_W-1:1];
  endfunction

  function automatic magnitude_t magnitude(sample_t x);
    return x[SAMPLE_W-1] ? magnitude_t'(-x) : magnitude_t'(x);
  endfunction

  // Arriving samples
  assign new_sample = bit_word_i.sample;

  // Held word followed by the arriving one
  always_comb begin
    sample = {new_sample, held_sample_q};
    mode   = {mode_i[0], held_mode_q};
  end

  // Mid-points and raw decisions
  always_comb begin
    for (int n = 0; n <= LANES; n++) begin
      midpoint[n] = mid(sample[n], sample[n+1]);
      value[n] = (mode[n].target == TARGET_ABBA) ? midpoint[n] : sample[n];
      raw[n] = !value[n][SAMPLE_W-1];
    end
  end

  // Rule A pairs
  always_comb begin
    logic carry;
    carry = pair_flip_q;
    pair_flip[0] = carry;
    for (int n = 0; n < LANES; n++) begin
      sample_t crossing;
      crossing = (mode[n+1].target == TARGET_ABBA) ? sample[n+1] : midpoint[n];
      qualifies[n] = mode[n+1].rll_enable && !mode[n+1].fresh && (raw[n] == raw[n+1]) &&
          (crossing[SAMPLE_W-1] == raw[n]);
      carry = qualifies[n] && !carry;
      pair_flip[n+1] = carry;
    end
  end

  // Sliced word
  always_comb begin
    sliced_d.valid = in_valid_i && held_valid_q;
    sliced_d.index = held_index_q;
    sliced_d.defect = held_defect_q;
    sliced_d.tag = held_tag_q;
    sliced_d.mode = held_mode_q;
    for (int lane = 0; lane < LANES; lane++) begin
      sliced_d.sample[lane] = sample[lane];
      sliced_d.midpoint[lane] = midpoint[lane];
      sliced_d.raw[lane] = raw[lane];
      sliced_d.flip_a[lane] = pair_flip[lane] || pair_flip[lane+1];
      sliced_d.bits[lane] = raw[lane] ^ sliced_d.flip_a[lane];
      sliced_d.magnitude[lane] = magnitude(value[lane]);
    end
  end

  // Held word and pair state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_index_q <= '0;
      held_sample_q <= '0;
      held_mode_q <= '0;
      held_defect_q <= '0;
      held_tag_q <= '0;
      pair_flip_q <= 1'b0;
    end else if (soft_rst_i) begin
      held_valid_q <= 1'b0;
      held_index_q <= '0;
      held_sample_q <= '0;
      held_mode_q <= '0;
      held_defect_q <= '0;
      held_tag_q <= '0;
      pair_flip_q <= 1'b0;
    end else if (in_valid_i) begin
      held_valid_q <= 1'b1;
      held_index_q <= bit_word_i.index;
      held_sample_q <= new_sample;
      held_mode_q <= mode_i;
      held_defect_q <= bit_word_i.defect;
      held_tag_q <= bit_word_i.tag;
      pair_flip_q <= held_valid_q && pair_flip[LANES];
    end
  end

  // Sliced word register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sliced_q <= '0;
    end else if (soft_rst_i) begin
      sliced_q <= '0;
    end else begin
      sliced_q <= sliced_d;
    end
  end

  assign sliced_o = sliced_q;

  // No bit flipped by two rule-A pairs
  `SW_ASSERT(a_pairs_never_overlap,
             !sliced_d.valid || ((pair_flip[LANES:1] & pair_flip[LANES-1:0]) == '0))
  `SW_ASSERT_KNOWN(sliced_valid_known, sliced_q.valid)

endmodule
