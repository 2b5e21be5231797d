// Internal word formats of the defect detector

package sw_defect_pkg;

  import sw_pkg::*;

  // Envelopes carry 8 fraction bits below the sample LSB
  localparam int ENV_FRAC = 8;
  localparam int ENV_W = SAMPLE_W + ENV_FRAC;
  localparam int SHIFT_W = 5;
  localparam int PRE_GUARD_W = 6;
  localparam int POST_GUARD_W = 12;

  // Word test, reference gain 2^-6 per word and limits in sample units
  localparam int REFERENCE_SHIFT = 6;
  localparam int QUIET_BASE = 128;
  localparam int MISS_OFFSET = 2;
  localparam int NEAR_MARGIN = 8;
  localparam int LIFT_MARGIN = 256;
  localparam int PEAK_MARGIN = 224;
  localparam int FLAT_MARGIN = 40;
  localparam int FLAT_STEP = 16;

  // Noise gate, G decays by 2^-GATE_SHIFT per word and never exceeds GATE_EVENT << GATE_SHIFT
  localparam int GATE_EVENT = 1024;
  localparam int GATE_SHIFT = 9;
  localparam int GATE_LIMIT = 1536;
  localparam int GATE_MAX = GATE_EVENT << GATE_SHIFT;
  localparam int GATE_W = $clog2(GATE_MAX + 1);

  // Marks travel this many words beside the detector path, so the pre-guard can reach
  // back as many words
  localparam int MARK_WORDS = 15;
  localparam int MARK_CLOCKS = 5;
  localparam int PRE_GUARD_MAX = LANES * MARK_WORDS;

  typedef logic [PRE_GUARD_W-1:0] pre_guard_t;
  typedef logic [POST_GUARD_W-1:0] post_guard_t;

  // Working copy, pre-guard already clamped
  typedef struct packed {
    logic [SHIFT_W-1:0] attack_shift;
    logic [SHIFT_W-1:0] decay_shift;
    logic [SAMPLE_W-1:0] dropout_level;
    sample_t bright_level;
    pre_guard_t pre_guard;
    post_guard_t post_guard;
    logic [SAMPLE_W-1:0] dropout_hyst;
    logic [SAMPLE_W-1:0] bright_hyst;
  } defect_mode_t;

  // Word condition from the envelope followers
  typedef struct packed {
    logic valid;
    bit_index_t index;
    logic defective;
    pre_guard_t pre_guard;
    post_guard_t post_guard;
  } defect_cond_t;

endpackage
