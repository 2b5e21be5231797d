// Internal widths and formats of the adaptive equalizer

package sw_adeq_pkg;

  import sw_pkg::*;

  // Each submodule uses a subset
  /* verilator lint_off UNUSEDPARAM */

  // Filter window: lane l of a word needs the ten samples before it
  localparam int WINDOW = EQ_TAPS + LANES - 1;

  // Input words kept: three for the filter, nine for the gradient of word m - 6
  localparam int HIST_WORDS = 9;
  localparam int GRAD_OLDEST = 8;

  // Coefficients are the top 12 bits of the tap, 10 fractional bits
  localparam int FIR_COEF_W = 12;
  localparam int COEF_SHIFT = EQ_TAP_W - FIR_COEF_W;
  localparam int INIT_SHIFT = EQ_TAP_W - COEF_W;
  localparam int PROD_W = SAMPLE_W + FIR_COEF_W;
  localparam int ACC_W = PROD_W + 3;
  localparam int OUT_SHIFT = 10;
  localparam int LOW_TAPS = 6;

  // Reference and error
  localparam int REF_W = 12;
  localparam int ERR_W = 13;
  localparam int EXP_W = 4;
  localparam int EXP_MAX = 11;

  // Gradient: a lane term is +-(x << p), the sum of four plus the rounding half
  localparam int TERM_W = SAMPLE_W + EXP_MAX + 1;
  localparam int GRAD_W = TERM_W + 3;
  localparam int MU_ZERO_SHIFT = 24;

  // Leak difference 64 * init - tap, and the tap update sum
  localparam int LEAK_W = EQ_TAP_W + 2;
  localparam int UPDATE_W = GRAD_W + 1;

  // Error queue from the output side back to the input side
  localparam int QUEUE_DEPTH = 6;
  localparam int QUEUE_FILL_W = 3;
  localparam int QUEUE_MAX_FILL = 5;
  localparam int POP_START = 6;

  // Words of a new working copy that give no error
  localparam int ADAPT_START = 3;

  localparam logic signed [EQ_TAP_W-1:0] TAP_MAX = {1'b0, {(EQ_TAP_W - 1) {1'b1}}};
  localparam logic signed [EQ_TAP_W-1:0] TAP_MIN = {1'b1, {(EQ_TAP_W - 1) {1'b0}}};

  /* verilator lint_on UNUSEDPARAM */

  typedef logic signed [EQ_TAP_W-1:0] tap_t;
  typedef logic signed [COEF_W-1:0] tap_init_t;
  typedef logic signed [FIR_COEF_W-1:0] fir_coef_t;
  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GRAD_W-1:0] grad_t;

  // Quantized error of one lane: idle, or -+2^exponent
  typedef struct packed {
    logic active;
    logic negative;
    logic [EXP_W-1:0] exponent;
  } lane_error_t;

  typedef lane_error_t [LANES-1:0] word_error_t;

  // Samples x[4j + w - 10] for w = 0 .. WINDOW - 1 from words j (index 0) back to j - 3
  function automatic sample_t [WINDOW-1:0] window_of(sample_t [3:0][LANES-1:0] words);
    sample_t [WINDOW-1:0] window;
    for (int w = 0; w < WINDOW; w++) begin
      window[w] = words[3-(w+2)/LANES][(w+2)%LANES];
    end
    return window;
  endfunction

  // Working copy of the equalizer fields
  typedef struct packed {
    logic [4:0] mu_shift;
    logic [4:0] leak_shift;
    tap_init_t [EQ_TAPS-1:0] tap_init;
    target_e target;
    logic [LEVEL_W-1:0] level_a;
    logic [LEVEL_W-1:0] level_b;
  } eq_mode_t;

  // Pipeline tag of a word inside the filter
  typedef struct packed {
    logic valid;
    logic adapt;
    bit_index_t index;
    lane_mask_t defect;
    switch_tag_t tag;
  } eq_meta_t;

endpackage
