// Types shared inside the lock-quality check

package sw_lqc_pkg;

  import sw_pkg::*;

  localparam int ERROR_CLIP = 255;
  localparam int SQUARE_W = 16;
  localparam int WORD_S1_W = ERROR_W + 2;
  localparam int WORD_S2_W = SQUARE_W + 2;
  localparam int S1_W = 18;
  localparam int S2_W = 23;
  localparam int LANE_COUNT_W = 8;
  localparam int P_W = 20;
  localparam int WORD_COUNT_W = 6;
  localparam int BOUND_W = 16;
  localparam int MSQ_BOUND_W = 21;
  localparam int MSQ_SCALE_SHIFT = 6;
  localparam int CHECK_WORDS = 2;
  localparam int SETTLE_WORDS = 512;
  localparam int HOLD_W = 10;

  // Residual burst over two words: the pair's mean square against msq_limit times these, and
  // the words that a verdict waits for a burst after its window has closed
  localparam int BURST_SCALE_THRESHOLD = 128;
  localparam int BURST_SCALE_VITERBI = 48;
  localparam int PAIR_S2_W = WORD_S2_W + 1;
  localparam int PAIR_LANES_W = 4;
  localparam int REACH_WORDS = 3;
  localparam int BURST_WORDS_MAX = 4;
  localparam int BURST_COUNT_W = 3;

  // What a failure after the settle time does next
  typedef enum logic [1:0] {
    ESCALATE_REINIT  = 2'd0,
    ESCALATE_RESTART = 2'd1,
    ESCALATE_SPENT   = 2'd2
  } escalation_e;

  // Zero-crossing values of one decision word, travelling with its timing residual
  typedef struct packed {
    lane_mask_t transition;
    sample_t [LANES-1:0] value;
  } crossing_t;

  // One word after alignment, with its used lanes
  typedef struct packed {
    logic valid;
    logic restart;
    logic frame_switch;
    logic defect;
    logic viterbi;
    bit_index_t index;
    lock_state_e lock_state;
    logic lost;
    logic offset;
    logic signed [PHASE_SUM_W-1:0] phase_sum;
    logic [2:0] phase_count;
    logic [2:0] violations;
    logic signed [LANES-1:0][ERROR_W-1:0] mean;
    lane_mask_t mean_used;
    logic signed [LANES-1:0][ERROR_W-1:0] error;
    lane_mask_t used;
    lqc_cfg_t cfg;
  } lqc_word_t;

  // One word after accumulation, with the window sums when it closes a window
  typedef struct packed {
    logic valid;
    logic restart;
    logic frame_switch;
    logic close;
    bit_index_t index;
    lock_state_e lock_state;
    logic lost;
    logic offset;
    lqc_cfg_t cfg;
    bit_index_t first;
    logic [WORD_COUNT_W-1:0] words;
    logic acquiring;
    logic defect;
    logic burst;
    logic [BURST_COUNT_W-1:0] bursts;
    logic signed [S1_W-1:0] s1;
    logic [S2_W-1:0] s2;
    logic [LANE_COUNT_W-1:0] lanes;
    logic [LANE_COUNT_W-1:0] mean_lanes;
    logic signed [P_W-1:0] phase;
    logic [LANE_COUNT_W-1:0] phase_count;
    logic [LANE_COUNT_W-1:0] violations;
  } lqc_sums_t;

  // Clamps that keep the accumulators inside their widths whatever the registers hold
  function automatic logic [2:0] clamp_shift(input logic [2:0] shift);
    if (shift < 3'(LQC_WINDOW_SHIFT_MIN)) return 3'(LQC_WINDOW_SHIFT_MIN);
    if (shift > 3'(LQC_WINDOW_SHIFT_MAX)) return 3'(LQC_WINDOW_SHIFT_MAX);
    return shift;
  endfunction

  function automatic logic [3:0] clamp_settle(input logic [3:0] settle);
    return (settle < 4'(LQC_SETTLE_MIN)) ? 4'(LQC_SETTLE_MIN) : settle;
  endfunction

  function automatic logic locked(input lock_state_e state);
    return state == LOCK_TRACK || state == LOCK_HOLD;
  endfunction

endpackage
