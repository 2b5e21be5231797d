// Reference and power-of-two error quantizer of the adaptive equalizer.
// The threshold decisions arrive two clocks ahead of the filter output of the word they
// pair with, so we delay them by two clocks and keep one word of history on both sides.
// When output word j + 1 leaves the filter, the error of output word j is formed from its
// samples and the corrected bits j - 2 and j - 1, and pushed towards the update queue. The
// unquantized error is exported one clock later for the lock-quality check.

`include "sw_assert.svh"

module sw_adeq_error
  import sw_pkg::*;
  import sw_adeq_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag is not needed here
    input  bit_word_t                     eq_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          adapt_i,
    /* verilator lint_off UNUSEDSIGNAL */  // index is only checked, samples are not used
    input  decision_word_t                decision_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          clear_i,
    input  target_e                       target_i,
    input  logic            [LEVEL_W-1:0] level_a_i,
    input  logic            [LEVEL_W-1:0] level_b_i,
    output logic                          push_o,
    output word_error_t                   error_o,
    output detector_error_t               export_o
);

  localparam int DECISION_CLOCKS = 2;
  localparam int BITS_SPAN = 2 * LANES - 1;

  typedef logic signed [REF_W-1:0] reference_t;
  typedef logic signed [ERR_W-1:0] error_t;
  typedef logic signed [ERROR_W-1:0] export_error_t;

  localparam error_t EXPORT_MAX = error_t'(2 ** (ERROR_W - 1) - 1);
  localparam error_t EXPORT_MIN = error_t'(-(2 ** (ERROR_W - 1)));

  logic [DECISION_CLOCKS-1:0] decision_valid_q;
  lane_mask_t [DECISION_CLOCKS-1:0] decision_bits_q;
  logic [LANES-1:1] older_bits_q;
  sample_t [LANES-1:0] held_sample_q;
  lane_mask_t held_defect_q;
  logic held_adapt_q;
  logic held_valid_q;
  bit_index_t held_index_q;
  logic [BITS_SPAN-1:0] span;
  export_error_t [LANES-1:0] clipped;
  lane_mask_t used;
  detector_error_t export_q;
  reference_t level_b;
  reference_t double_a;
  reference_t double_b;

  // Decisions two clocks late, in step with the filter output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= '0;
      decision_bits_q  <= '0;
    end else if (soft_rst_i) begin
      decision_valid_q <= '0;
      decision_bits_q  <= '0;
    end else begin
      decision_valid_q <= {decision_valid_q[0], decision_i.valid};
      decision_bits_q  <= {decision_bits_q[0], decision_i.bits};
    end
  end

  // One output word and one decision word of history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_bits_q  <= '0;
      held_sample_q <= '0;
      held_defect_q <= '0;
      held_adapt_q  <= 1'b0;
      held_valid_q  <= 1'b0;
      held_index_q  <= '0;
    end else if (soft_rst_i) begin
      older_bits_q  <= '0;
      held_sample_q <= '0;
      held_defect_q <= '0;
      held_adapt_q  <= 1'b0;
      held_valid_q  <= 1'b0;
      held_index_q  <= '0;
    end else if (eq_word_i.valid) begin
      older_bits_q  <= decision_bits_q[DECISION_CLOCKS-1][LANES-1:1];
      held_sample_q <= eq_word_i.sample;
      held_index_q  <= eq_word_i.index;
      held_defect_q <= eq_word_i.defect;
      held_adapt_q  <= adapt_i && !clear_i;
      held_valid_q  <= 1'b1;
    end else if (clear_i) begin
      held_adapt_q <= 1'b0;
    end
  end

  // Bits 4j - 7 to 4j - 1, oldest first
  assign span = {decision_bits_q[DECISION_CLOCKS-1], older_bits_q};
  assign level_b = reference_t'(level_b_i);
  assign double_a = reference_t'({level_a_i, 1'b0});
  assign double_b = reference_t'({level_b_i, 1'b0});

  // Reference, error and quantizer per lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic logic [3:0] bits = span[lane+:4];
      automatic reference_t outer = '0;
      automatic reference_t inner = '0;
      automatic error_t error;
      automatic logic [ERR_W-2:0] magnitude;
      automatic logic [EXP_W-1:0] exponent = '0;

      if (target_i == TARGET_ABBA) begin
        if (bits[0] == bits[3]) outer = bits[3] ? double_a : -double_a;
        if (bits[1] == bits[2]) inner = bits[2] ? double_b : -double_b;
      end else begin
        if (bits[1] == bits[3]) outer = bits[3] ? double_a : -double_a;
        inner = bits[2] ? level_b : -level_b;
      end

      error = error_t'(held_sample_q[lane]) - error_t'(outer) - error_t'(inner);
      magnitude = error[ERR_W-1] ? (ERR_W - 1)'(-error) : error[ERR_W-2:0];
      for (int bit_pos = 0; bit_pos <= EXP_MAX; bit_pos++) begin
        if (magnitude[bit_pos]) exponent = EXP_W'(bit_pos);
      end

      used[lane] = held_adapt_q && !held_defect_q[lane] && !clear_i;
      error_o[lane].active = used[lane] && (error != '0);
      error_o[lane].negative = !error[ERR_W-1];
      error_o[lane].exponent = exponent;

      if (!used[lane]) begin
        clipped[lane] = '0;
      end else if (error > EXPORT_MAX) begin
        clipped[lane] = export_error_t'(EXPORT_MAX);
      end else if (error < EXPORT_MIN) begin
        clipped[lane] = export_error_t'(EXPORT_MIN);
      end else begin
        clipped[lane] = export_error_t'(error);
      end
    end
  end

  assign push_o = eq_word_i.valid && held_valid_q;

  // Exported error. Its bits are those of the word before the held one, in the sense of the
  // target, so the index steps back one word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      export_q <= '0;
    end else if (soft_rst_i) begin
      export_q <= '0;
    end else begin
      export_q.valid <= push_o;
      export_q.used  <= push_o ? used : '0;
      if (push_o) begin
        export_q.index <= held_index_q - bit_index_t'(LANES);
        export_q.error <= clipped;
      end
    end
  end

  assign export_o = export_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // Output words seen since reset, saturating at 2, and the decision index two clocks late
  logic [1:0] out_words_q;
  bit_index_t [DECISION_CLOCKS-1:0] decision_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_words_q <= '0;
      decision_index_q <= '0;
    end else if (soft_rst_i) begin
      out_words_q <= '0;
      decision_index_q <= '0;
    end else begin
      if (eq_word_i.valid && out_words_q != 2'd2) out_words_q <= out_words_q + 1'b1;
      decision_index_q <= {decision_index_q[0], decision_i.index};
    end
  end

  logic decision_due;
  logic decision_late;
  bit_index_t decision_index;
  bit_index_t expected_index;

  assign decision_due   = eq_word_i.valid && out_words_q == 2'd2;
  assign decision_late  = decision_valid_q[DECISION_CLOCKS-1];
  assign decision_index = decision_index_q[DECISION_CLOCKS-1];
  assign expected_index = eq_word_i.index - bit_index_t'(2 * LANES);

  // Decision word j - 2 arrives exactly with output word j, from output word 2 on
  `SW_ASSERT(decision_aligned, !soft_rst_i |-> decision_late == decision_due)
  `SW_ASSERT(decision_index_matches,
             decision_late && !soft_rst_i |-> decision_index == expected_index)
  `SW_ASSERT(
      clear_idles_lanes,
      !clear_i || error_o[0].active + error_o[1].active + error_o[2].active + error_o[3].active == 0)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
