// Internal formats of the asymmetry unit and limit equalizer

package sw_asym_pkg;

  import sw_pkg::*;

  // Baseline accumulator in sample units with 16 fraction bits
  localparam int BASE_FRAC = 16;
  localparam int ACC_W = SAMPLE_W + BASE_FRAC;
  localparam int SHIFT_W = 5;
  localparam int ACQ_W = 8;
  // The restart value is the envelope mid-point averaged over about 2^MID_AVERAGE_SHIFT
  // words. A single mid-point swings by tens of sample units with the local run pattern, and
  // a 16-word average still spreads by about 17 units on DC-free data.
  localparam int MID_AVERAGE_SHIFT = 6;
  localparam int MID_SUM_W = SAMPLE_W + MID_AVERAGE_SHIFT + 2;

  // Sum of up to four crossing values
  localparam int CROSS_W = SAMPLE_W + 2;

  // Boost in two's complement with 9 fraction bits
  localparam int BOOST_FRAC = COEF_W - 1;
  localparam int TAP_SUM_W = SAMPLE_W + 2;
  localparam int PRODUCT_W = TAP_SUM_W + COEF_W;

  typedef logic signed [ACC_W-1:0] base_acc_t;
  typedef logic signed [CROSS_W-1:0] cross_sum_t;
  typedef logic signed [TAP_SUM_W-1:0] tap_sum_t;
  typedef logic signed [COEF_W-1:0] boost_t;

  // Decision word with the freeze and lock state of its clock, as the loop takes it
  typedef struct packed {
    logic valid;
    bit_index_t index;
    lane_mask_t bits;
    sample_t [LANES-1:0] crossing;
    logic freeze;
    lock_state_e lock_state;
  } loop_word_t;

  // Working copy
  typedef struct packed {
    logic [SHIFT_W-1:0] baseline_shift;
    logic [SHIFT_W-1:0] cross_shift;
    logic [SHIFT_W-1:0] acq_shift;
    logic [ACQ_W-1:0] acq_words;
    logic [SAMPLE_W-1:0] limit_level;
    boost_t boost;
    logic bypass;
  } asym_mode_t;

  // Boost fields each word carries to the output stage
  typedef struct packed {
    boost_t boost;
    logic   bypass;
  } boost_mode_t;

  // Limit-equalizer fields of an arriving word
  typedef struct packed {
    logic [SAMPLE_W-1:0] limit_level;
    boost_mode_t filter;
  } limit_mode_t;

endpackage
