// Four-lane 11-tap filter of the adaptive equalizer, four clocks from word to output.
// The input history and the coefficient set load only when a word arrives, so every word
// is filtered with the coefficients chosen in its own arrival clock. Products, two partial
// sums per lane and the rounded, saturated output follow in one clock each.

`include "sw_assert.svh"

module sw_adeq_fir
  import sw_pkg::*;
  import sw_adeq_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               soft_rst_i,
    input  logic                               in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // valid comes gated by the soft reset
    input  bit_word_t                          bit_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               adapt_i,
    input  logic                               clear_i,
    input  fir_coef_t [EQ_TAPS-1:0]            coef_i,
    output sample_t   [        3:0][LANES-1:0] grad_words_o,
    output bit_word_t                          eq_word_o,
    output logic                               adapt_o
);

  localparam int STAGES = 4;
  localparam acc_t OUT_HALF = acc_t'(1) <<< (OUT_SHIFT - 1);
  localparam int SCALED_W = ACC_W - OUT_SHIFT;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  localparam scaled_t OUT_MAX = scaled_t'(2 ** (SAMPLE_W - 1) - 1);
  localparam scaled_t OUT_MIN = scaled_t'(-(2 ** (SAMPLE_W - 1)));

  sample_t [HIST_WORDS-1:0][LANES-1:0] history_q;
  fir_coef_t [EQ_TAPS-1:0] coef_q;
  eq_meta_t [STAGES-1:0] meta_q;
  sample_t [WINDOW-1:0] window;
  product_t [LANES-1:0][EQ_TAPS-1:0] product_q;
  acc_t [LANES-1:0] low;
  acc_t [LANES-1:0] high;
  acc_t [LANES-1:0] low_q;
  acc_t [LANES-1:0] high_q;
  sample_t [LANES-1:0] out_sample_q;

  // Input history, newest word first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (soft_rst_i) begin
      history_q <= '0;
    end else if (in_valid_i) begin
      history_q <= {history_q[HIST_WORDS-2:0], bit_word_i.sample};
    end
  end

  assign grad_words_o = history_q[GRAD_OLDEST:GRAD_OLDEST-3];

  // Coefficients of the arriving word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (in_valid_i) begin
      coef_q <= coef_i;
    end
  end

  // Word tags through the stages, adaptation flags dropped at a load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (soft_rst_i) begin
      meta_q <= '0;
    end else begin
      meta_q[0].valid  <= in_valid_i;
      meta_q[0].adapt  <= in_valid_i && adapt_i && !clear_i;
      meta_q[0].index  <= bit_word_i.index;
      meta_q[0].defect <= bit_word_i.defect;
      meta_q[0].tag    <= bit_word_i.tag;
      for (int stage = 1; stage < STAGES; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
        meta_q[stage].adapt <= meta_q[stage-1].adapt && !clear_i;
      end
    end
  end

  // Products. The arithmetic stages have no reset, because the word tags qualify them.
  assign window = window_of(history_q[3:0]);

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < EQ_TAPS; tap++) begin
        product_q[lane][tap] <= window[lane-tap+EQ_TAPS-1] * coef_q[tap];
      end
    end
  end

  // Partial sums
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      low[lane]  = '0;
      high[lane] = '0;
      for (int tap = 0; tap < LOW_TAPS; tap++) begin
        low[lane] = low[lane] + ACC_W'(product_q[lane][tap]);
      end
      for (int tap = LOW_TAPS; tap < EQ_TAPS; tap++) begin
        high[lane] = high[lane] + ACC_W'(product_q[lane][tap]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_q  <= low;
    high_q <= high;
  end

  // Rounded and saturated output
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic acc_t sum = low_q[lane] + high_q[lane] + OUT_HALF;
      automatic scaled_t scaled = scaled_t'(sum >>> OUT_SHIFT);
      if (scaled > OUT_MAX) begin
        out_sample_q[lane] <= sample_t'(OUT_MAX);
      end else if (scaled < OUT_MIN) begin
        out_sample_q[lane] <= sample_t'(OUT_MIN);
      end else begin
        out_sample_q[lane] <= sample_t'(scaled);
      end
    end
  end

  always_comb begin
    eq_word_o.valid  = meta_q[STAGES-1].valid;
    eq_word_o.index  = meta_q[STAGES-1].index;
    eq_word_o.sample = out_sample_q;
    eq_word_o.fresh  = '0;
    eq_word_o.defect = meta_q[STAGES-1].defect;
    eq_word_o.tag    = meta_q[STAGES-1].tag;
  end

  assign adapt_o = meta_q[STAGES-1].adapt;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(out_valid_known, eq_word_o.valid)
  `SW_ASSERT(adapt_only_valid, !adapt_o || eq_word_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
