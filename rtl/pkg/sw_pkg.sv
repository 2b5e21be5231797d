// Shared widths, word formats and configuration types of Stanwood-PRML

package sw_pkg;

  // Each unit uses a subset of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // Datapath geometry
  localparam int LANES = 4;
  localparam int LANE_W = 2;
  localparam int ADC_W = 8;
  localparam int SAMPLE_W = 10;
  localparam int INDEX_W = 16;

  // NCO and interpolator, times in samples with NCO_FRAC_W fraction bits
  localparam int NCO_W = 24;
  localparam int NCO_FRAC_W = 19;
  localparam int NCO_TIME_W = 25;
  localparam int NCO_MULT_W = 26;
  localparam int NCO_SUM_W = 27;
  localparam int NCO_KICK_SUM_W = 22;
  localparam int MU_W = 10;
  localparam int KICK_W = 22;
  localparam int FREQ_W = 21;
  localparam logic [NCO_W-1:0] NCO_PERIOD_MIN = 24'd532273;
  localparam logic [NCO_W-1:0] NCO_PERIOD_MAX = 24'd8388608;
  localparam logic [NCO_W-1:0] NCO_GAP_MIN = 24'd262144;
  localparam logic signed [NCO_TIME_W-1:0] NCO_TIME_MIN = -25'sd1572864;

  // Front end
  localparam int GAIN_W = 8;
  localparam int OFFSET_W = 8;
  localparam int FIR_TAPS = 15;
  localparam int COEF_W = 10;

  // Adaptive equalizer and Viterbi
  localparam int EQ_TAPS = 11;
  localparam int EQ_TAP_W = 16;
  localparam int LEVEL_W = 9;
  localparam int VIT_LEVELS = 10;
  localparam int VIT_LEVEL_W = 10;
  localparam int VIT_MARGIN_W = 12;

  // Phase error reported by the timing loop to the quality monitor
  localparam int PHASE_ERR_W = 12;

  // Mode tables
  localparam int MODES = 4;
  localparam int MODE_W = 2;
  localparam int MODE_WORDS = 64;

  // Output stream
  localparam int AXIS_DATA_W = 32;
  localparam int COUNT_W = 6;
  localparam int AXIS_USER_W = AXIS_DATA_W + 5 + COUNT_W;
  localparam int OUT_FIFO_DEPTH = 16;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // Fixed latencies of the long detector path, in words plus clocks. The equalizer and
  // the Viterbi detector each meet their share exactly, so that the threshold delay line
  // and the detector select line up bit for bit.
  localparam int EQ_LAT_WORDS = 0;
  localparam int EQ_LAT_CLOCKS = 4;
  localparam int VIT_LAT_WORDS = 14;
  localparam int VIT_LAT_CLOCKS = 2;
  localparam int VIT_PATH_WORDS = EQ_LAT_WORDS + VIT_LAT_WORDS;
  localparam int VIT_PATH_CLOCKS = EQ_LAT_CLOCKS + VIT_LAT_CLOCKS;

  // Lead of a frame-boundary switch ahead of the NCO, in bits
  localparam int SWITCH_LEAD_BITS = 128;

  // Lock-quality check. A re-init takes effect this many bits after the word that caused
  // it, which lies ahead of every adaptive unit's own position in the stream.
  localparam int ERROR_W = 11;
  localparam int PHASE_SUM_W = 15;
  localparam int REINIT_LEAD_BITS = 128;
  localparam int LQC_WINDOW_SHIFT_MIN = 3;
  localparam int LQC_WINDOW_SHIFT_MAX = 5;
  localparam int LQC_SETTLE_MIN = 1;
  localparam int LQC_MEAN_LIMIT_MAX = 12;
  localparam int LQC_MSQ_LIMIT_MAX = 255;
  localparam int LQC_PHASE_LIMIT_MAX = 64;

  // Safe ranges of single fields, clamped at write
  localparam int EQ_MU_SHIFT_MIN = 8;
  localparam int DEF_DECAY_SHIFT_MAX = 2;
  localparam int DEF_DROPOUT_LEVEL_MIN = 144;
  localparam int DEF_BRIGHT_LEVEL_MIN = 50;
  localparam int DEF_BRIGHT_LEVEL_MAX = 225;
  localparam int ASYM_BASELINE_SHIFT_MIN = 8;
  localparam int ASYM_CROSS_SHIFT_MIN = 6;
  localparam int ASYM_CROSS_SHIFT_MAX = 8;
  localparam int DEF_PRE_GUARD_MIN = 56;
  localparam int DEF_POST_GUARD_MIN = 64;
  localparam int DEF_DROPOUT_HYST_MIN = 96;
  localparam int DEF_BRIGHT_HYST_MIN = 64;
  // Two syncs of the longest frame (2 x 1932 bits) at a 2 % offset, rounded up
  localparam int ACQ_TIMEOUT_MIN = 4096;
  // Timing loop in TRACK
  localparam int TL_KP_TRACK_MAX = 14;
  localparam int TL_LOSS_VIOL_LIMIT_MAX = 16;
  localparam int TL_LOSS_WINDOW_MAX = 64;
  // Below the phase detector's lowest peak (about 44 LSBs on the archive row), so that the
  // big-error test can fire at all
  localparam int TL_LOSS_PHASE_LEVEL_MAX = 40;
  // Joint rule 3, the peak of the Viterbi target in sample LSBs
  localparam int VIT_PEAK_MIN = 128;
  localparam int VIT_PEAK_MAX = 511;

  // Enumerations
  typedef enum logic [1:0] {
    DECIM_1 = 2'd0,
    DECIM_2 = 2'd1,
    DECIM_4 = 2'd2,
    DECIM_8 = 2'd3
  } decim_e;

  typedef enum logic {
    TARGET_ABA  = 1'b0,
    TARGET_ABBA = 1'b1
  } target_e;

  typedef enum logic {
    RLL_D1 = 1'b0,
    RLL_D2 = 1'b1
  } rll_e;

  typedef enum logic {
    DET_THRESHOLD = 1'b0,
    DET_VITERBI   = 1'b1
  } detector_e;

  typedef enum logic [2:0] {
    LOCK_FREQ_ACQ     = 3'd0,
    LOCK_PHASE_ACQ    = 3'd1,
    LOCK_TRACK        = 3'd2,
    LOCK_HOLD         = 3'd3,
    LOCK_HOLD_EXPIRED = 3'd4
  } lock_state_e;

  // Basic scalar types
  typedef logic [ADC_W-1:0] adc_code_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [INDEX_W-1:0] bit_index_t;
  typedef logic [MODE_W-1:0] mode_t;
  typedef logic [LANES-1:0] lane_mask_t;

  // ADC word at the block input, lane 0 oldest
  typedef struct packed {
    logic valid;
    adc_code_t [LANES-1:0] code;
  } adc_word_t;

  // Front end output at the decimated rate. A fresh lane was computed from the FIR's zero
  // history after a restart.
  typedef struct packed {
    logic valid;
    sample_t [LANES-1:0] sample;
    lane_mask_t fresh;
  } sample_word_t;

  // Mode-switch tag carried with the bit word that holds bit B
  typedef struct packed {
    logic active;
    logic [LANE_W-1:0] lane;
    mode_t mode;
  } switch_tag_t;

  // Dense word of four samples at bit instants, lane 0 first. A fresh lane was interpolated
  // from a fresh sample or from the interpolator's zero history after a reset.
  typedef struct packed {
    logic valid;
    bit_index_t index;
    sample_t [LANES-1:0] sample;
    lane_mask_t fresh;
    lane_mask_t defect;
    switch_tag_t tag;
  } bit_word_t;

  // Threshold decisions with their samples and the zero-crossing value ahead of each bit
  typedef struct packed {
    logic valid;
    bit_index_t index;
    sample_t [LANES-1:0] sample;
    sample_t [LANES-1:0] crossing;
    lane_mask_t raw;
    lane_mask_t bits;
    lane_mask_t corrected;
    lane_mask_t defect;
    switch_tag_t tag;
  } decision_word_t;

  // Decided NRZ bits at the framer input
  typedef struct packed {
    logic valid;
    bit_index_t index;
    lane_mask_t bits;
    lane_mask_t erase;
    switch_tag_t tag;
  } detect_word_t;

  // Output word, one AXI4-Stream beat
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic frame_error;
    logic discontinuity;
    logic slip;
    logic sync_found;
    logic frame_start;
    logic [AXIS_DATA_W-1:0] erase;
  } axis_user_t;

  typedef struct packed {
    logic last;
    axis_user_t user;
    logic [AXIS_DATA_W-1:0] data;
  } out_word_t;

  // Timing loop to NCO
  typedef struct packed {
    logic freq_valid;
    logic signed [FREQ_W-1:0] freq;
    logic kick_valid;
    logic signed [KICK_W-1:0] kick;
  } nco_ctrl_t;

  // Sync events from the framer to the timing loop
  typedef struct packed {
    logic valid;
    bit_index_t index;
    logic [INDEX_W-1:0] distance;
    logic first;
  } sync_event_t;

  // Frame-boundary switch request from the framer to the NCO
  typedef struct packed {
    logic valid;
    bit_index_t index;
    mode_t mode;
  } switch_req_t;

  // Amplitude margin of the Viterbi detector, one value per input word
  typedef struct packed {
    logic valid;
    logic [VIT_MARGIN_W-1:0] margin;
  } vit_margin_t;

  // Phase-detector output of the timing loop, one value per zero crossing used
  typedef struct packed {
    logic valid;
    logic signed [PHASE_ERR_W-1:0] error;
  } phase_err_t;

  // Error of a detector against the reference level of the decided pattern, one word per
  // valid word: the equalizer's LMS error or the Viterbi's branch error
  typedef struct packed {
    logic valid;
    bit_index_t index;
    logic signed [LANES-1:0][ERROR_W-1:0] error;
    lane_mask_t used;
  } detector_error_t;

  // Timing-loop residuals of one decision word
  typedef struct packed {
    logic valid;
    bit_index_t index;
    lock_state_e lock_state;
    logic signed [PHASE_SUM_W-1:0] phase_sum;
    logic [2:0] phase_count;
    logic [2:0] violations;
    logic lost;
    logic offset;
  } timing_residual_t;

  // Verdict of one lock-quality window: the bits after the previous verdict's last bit up
  // to and including last
  typedef struct packed {
    logic valid;
    bit_index_t last;
    logic erase;
  } quality_verdict_t;

  // Re-initialization of the adaptive loops, applied from bit index on
  typedef struct packed {
    logic valid;
    logic baseline;
    logic taps;
    logic levels;
    bit_index_t index;
  } adapt_reinit_t;

  // Defect detector state towards the adaptive loops and the registers
  typedef struct packed {
    logic freeze;
    logic active;
    logic start;
    logic stop;
    bit_index_t first;
    bit_index_t last;
  } defect_state_t;

  // Software freeze bits of ADAPT_CTRL
  typedef struct packed {
    logic baseline;
    logic levels;
    logic taps;
  } adapt_ctrl_t;

  // Register access forwarded to the quality monitor and the capture buffer. setup is
  // the APB setup phase, so that a RAM read can start before the access phase.
  typedef struct packed {
    logic setup;
    logic access;
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } reg_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] rdata;
    logic error;
  } reg_rsp_t;

  // Per-mode configuration, one sub-structure per unit
  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    logic signed [OFFSET_W-1:0] offset;
    decim_e decim;
    logic signed [FIR_TAPS-1:0][COEF_W-1:0] coef;
  } fe_cfg_t;

  typedef struct packed {
    logic [NCO_W-1:0] period;
  } nco_cfg_t;

  // Period pipeline output: multiples of T, its halves, the kick limits behind a gap of T
  // or of its upper half, and the clamp flag
  typedef struct packed {
    logic clamped;
    logic signed [NCO_KICK_SUM_W-1:0] limit_period;
    logic signed [NCO_KICK_SUM_W-1:0] limit_upper;
    logic [NCO_W-1:0] half;
    logic [LANES-1:0][NCO_MULT_W-1:0] multiple;
  } nco_period_t;

  // Operand sets of the NCO: plain on the period in use, plain on the other period, or
  // mixed with bit B at candidate position 1 to 4
  typedef enum logic [1:0] {
    NCO_SET_ACTIVE,
    NCO_SET_OTHER,
    NCO_SET_MIXED
  } nco_set_e;

  typedef struct packed {
    nco_set_e kind;
    logic [2:0] position;
  } nco_set_t;

  typedef struct packed {
    logic [2:0] position;
    logic clamped;
    logic signed [LANES-1:0][NCO_SUM_W-1:0] offset;
  } nco_operands_t;

  typedef struct packed {
    target_e target;
    rll_e rll;
    logic rll_enable;
    detector_e detector;
    logic limit_eq_bypass;
    logic [LEVEL_W-1:0] level_a;
    logic [LEVEL_W-1:0] level_b;
  } detect_cfg_t;

  typedef struct packed {
    logic [4:0] kp_acq;
    logic [4:0] ki_acq;
    logic [4:0] kp_track;
    logic [4:0] ki_track;
    logic [4:0] run_min;
    logic [4:0] run_max;
    logic [4:0] fd1_shift;
    logic [7:0] fd1_window;
    logic [11:0] fd2_range;
    logic [15:0] frame_recip;
    logic [4:0] fd2_shift;
    logic [7:0] freq_lock_words;
    logic [7:0] phase_lock_level;
    logic [7:0] phase_lock_words;
    logic [15:0] hold_limit;
    logic [7:0] loss_viol_limit;
    logic [7:0] loss_window;
    logic [7:0] loss_phase_level;
    logic [15:0] acq_timeout;
  } tl_cfg_t;

  typedef struct packed {
    logic [31:0] pattern;
    logic [31:0] mask;
    logic [5:0] sync_len;
    logic [3:0] tolerance;
    logic [7:0] window;
    logic [3:0] miss_limit;
    logic [15:0] frame_len;
    logic [4:0] acq_run_a;
    logic [4:0] acq_run_b;
    logic [1:0] acq_run_tol;
    logic [5:0] acq_run_offset;
  } framer_cfg_t;

  typedef struct packed {
    logic [4:0] baseline_shift;
    logic [4:0] cross_shift;
    logic [4:0] acq_shift;
    logic [7:0] acq_words;
    logic [SAMPLE_W-1:0] limit_level;
    logic signed [COEF_W-1:0] boost;
  } asym_cfg_t;

  typedef struct packed {
    logic [4:0] mu_shift;
    logic [4:0] leak_shift;
    logic signed [EQ_TAPS-1:0][COEF_W-1:0] tap_init;
  } eq_cfg_t;

  typedef struct packed {
    logic [7:0] threshold;
  } vit_cfg_t;

  typedef struct packed {
    logic [4:0] attack_shift;
    logic [4:0] decay_shift;
    logic [SAMPLE_W-1:0] dropout_level;
    logic signed [SAMPLE_W-1:0] bright_level;
    logic [7:0] pre_guard;
    logic [11:0] post_guard;
    logic [SAMPLE_W-1:0] dropout_hyst;
    logic [SAMPLE_W-1:0] bright_hyst;
  } defect_cfg_t;

  typedef struct packed {
    logic [2:0] window_shift;
    logic [3:0] settle_windows;
    logic [7:0] viol_limit;
    logic [7:0] mean_limit;
    logic [7:0] msq_limit;
    logic [7:0] phase_limit;
  } lqc_cfg_t;

  typedef struct packed {
    fe_cfg_t fe;
    nco_cfg_t nco;
    detect_cfg_t detect;
    tl_cfg_t tl;
    framer_cfg_t framer;
    asym_cfg_t asym;
    eq_cfg_t eq;
    vit_cfg_t vit;
    defect_cfg_t defect;
    lqc_cfg_t lqc;
  } mode_cfg_t;

  // Mode entry as stored, one 32-bit register per word
  typedef logic [MODE_WORDS-1:0][APB_DATA_W-1:0] mode_words_t;

  // Word offsets inside a mode entry
  localparam int MW_FE_CTRL = 0;
  localparam int MW_FIR_COEF = 1;
  localparam int MW_NCO_PERIOD = 16;
  localparam int MW_SYNC_RUNS = 17;
  localparam int MW_DETECT_CTRL = 18;
  localparam int MW_PR_LEVELS = 19;
  localparam int MW_TL_GAIN = 20;
  localparam int MW_TL_FD1 = 21;
  localparam int MW_TL_FD2 = 22;
  localparam int MW_TL_LOCK = 23;
  localparam int MW_TL_HOLD = 24;
  localparam int MW_TL_LOSS = 25;
  localparam int MW_TL_ACQ = 26;
  localparam int MW_SYNC_PATTERN = 28;
  localparam int MW_SYNC_MASK = 29;
  localparam int MW_FRAMER_CTRL = 30;
  localparam int MW_FRAME_LEN = 31;
  localparam int MW_ASYM_CTRL = 32;
  localparam int MW_LIMIT_EQ = 33;
  localparam int MW_EQ_CTRL = 34;
  localparam int MW_EQ_TAP = 35;
  localparam int MW_VIT_CTRL = 46;
  localparam int MW_DEF_ENV = 48;
  localparam int MW_DEF_LEVEL = 49;
  localparam int MW_DEF_GUARD = 50;
  localparam int MW_ASYM_ACQ = 51;
  localparam int MW_LQC_CTRL = 52;
  localparam int MW_LQC_LIMIT = 53;
  localparam int MW_DEF_HYST = 54;

  // Writable bits of each mode word; all other bits read as zero
  function automatic logic [APB_DATA_W-1:0] mode_word_mask(int word);
    if (word == MW_FE_CTRL) return 32'h0003_FFFF;
    if (word >= MW_FIR_COEF && word < MW_FIR_COEF + FIR_TAPS) return 32'h0000_03FF;
    if (word == MW_NCO_PERIOD) return 32'h00FF_FFFF;
    if (word == MW_SYNC_RUNS) return 32'h3F03_1F1F;
    if (word == MW_DETECT_CTRL) return 32'h0000_001F;
    if (word == MW_PR_LEVELS) return 32'h01FF_01FF;
    if (word == MW_TL_GAIN) return 32'h1F1F_1F1F;
    if (word == MW_TL_FD1) return 32'hFF1F_1F1F;
    if (word == MW_TL_FD2) return 32'h1F00_0FFF;
    if (word == MW_TL_LOCK) return 32'h00FF_FFFF;
    if (word == MW_TL_HOLD) return 32'hFFFF_FFFF;
    if (word == MW_TL_LOSS) return 32'h00FF_FFFF;
    if (word == MW_TL_ACQ) return 32'h0000_FFFF;
    if (word == MW_SYNC_PATTERN) return 32'hFFFF_FFFF;
    if (word == MW_SYNC_MASK) return 32'hFFFF_FFFF;
    if (word == MW_FRAMER_CTRL) return 32'h0FFF_0F3F;
    if (word == MW_FRAME_LEN) return 32'h0000_FFFF;
    if (word == MW_ASYM_CTRL) return 32'h03FF_1F1F;
    if (word == MW_LIMIT_EQ) return 32'h0000_03FF;
    if (word == MW_EQ_CTRL) return 32'h0000_1F1F;
    if (word >= MW_EQ_TAP && word < MW_EQ_TAP + EQ_TAPS) return 32'h0000_03FF;
    if (word == MW_VIT_CTRL) return 32'h0000_00FF;
    if (word == MW_DEF_ENV) return 32'h0000_1F1F;
    if (word == MW_DEF_LEVEL) return 32'h03FF_03FF;
    if (word == MW_DEF_GUARD) return 32'h000F_FFFF;
    if (word == MW_ASYM_ACQ) return 32'h0000_FF1F;
    if (word == MW_LQC_CTRL) return 32'h00FF_0F07;
    if (word == MW_LQC_LIMIT) return 32'h00FF_FFFF;
    if (word == MW_DEF_HYST) return 32'h03FF_03FF;
    return '0;
  endfunction

  // Field decode of a stored mode entry
  function automatic mode_cfg_t mode_decode(mode_words_t w);
    mode_cfg_t c;
    c.fe.gain = w[MW_FE_CTRL][7:0];
    c.fe.offset = w[MW_FE_CTRL][15:8];
    c.fe.decim = decim_e'(w[MW_FE_CTRL][17:16]);
    for (int tap = 0; tap < FIR_TAPS; tap++) begin
      c.fe.coef[tap] = w[MW_FIR_COEF+tap][COEF_W-1:0];
    end

    c.nco.period = w[MW_NCO_PERIOD][NCO_W-1:0];

    c.detect.target = target_e'(w[MW_DETECT_CTRL][0]);
    c.detect.rll = rll_e'(w[MW_DETECT_CTRL][1]);
    c.detect.rll_enable = w[MW_DETECT_CTRL][2];
    c.detect.detector = detector_e'(w[MW_DETECT_CTRL][3]);
    c.detect.limit_eq_bypass = w[MW_DETECT_CTRL][4];
    c.detect.level_a = w[MW_PR_LEVELS][8:0];
    c.detect.level_b = w[MW_PR_LEVELS][24:16];

    c.tl.kp_acq = w[MW_TL_GAIN][4:0];
    c.tl.ki_acq = w[MW_TL_GAIN][12:8];
    c.tl.kp_track = w[MW_TL_GAIN][20:16];
    c.tl.ki_track = w[MW_TL_GAIN][28:24];
    c.tl.run_min = w[MW_TL_FD1][4:0];
    c.tl.run_max = w[MW_TL_FD1][12:8];
    c.tl.fd1_shift = w[MW_TL_FD1][20:16];
    c.tl.fd1_window = w[MW_TL_FD1][31:24];
    c.tl.fd2_range = w[MW_TL_FD2][11:0];
    c.tl.fd2_shift = w[MW_TL_FD2][28:24];
    c.tl.frame_recip = w[MW_TL_HOLD][31:16];
    c.tl.freq_lock_words = w[MW_TL_LOCK][7:0];
    c.tl.phase_lock_level = w[MW_TL_LOCK][15:8];
    c.tl.phase_lock_words = w[MW_TL_LOCK][23:16];
    c.tl.hold_limit = w[MW_TL_HOLD][15:0];
    c.tl.loss_viol_limit = w[MW_TL_LOSS][7:0];
    c.tl.loss_window = w[MW_TL_LOSS][15:8];
    c.tl.loss_phase_level = w[MW_TL_LOSS][23:16];
    c.tl.acq_timeout = w[MW_TL_ACQ][15:0];

    c.framer.pattern = w[MW_SYNC_PATTERN];
    c.framer.mask = w[MW_SYNC_MASK];
    c.framer.sync_len = w[MW_FRAMER_CTRL][5:0];
    c.framer.tolerance = w[MW_FRAMER_CTRL][11:8];
    c.framer.window = w[MW_FRAMER_CTRL][23:16];
    c.framer.miss_limit = w[MW_FRAMER_CTRL][27:24];
    c.framer.frame_len = w[MW_FRAME_LEN][15:0];
    c.framer.acq_run_a = w[MW_SYNC_RUNS][4:0];
    c.framer.acq_run_b = w[MW_SYNC_RUNS][12:8];
    c.framer.acq_run_tol = w[MW_SYNC_RUNS][17:16];
    c.framer.acq_run_offset = w[MW_SYNC_RUNS][29:24];

    c.asym.baseline_shift = w[MW_ASYM_CTRL][4:0];
    c.asym.cross_shift = w[MW_ASYM_CTRL][12:8];
    c.asym.limit_level = w[MW_ASYM_CTRL][25:16];
    c.asym.boost = w[MW_LIMIT_EQ][COEF_W-1:0];
    c.asym.acq_shift = w[MW_ASYM_ACQ][4:0];
    c.asym.acq_words = w[MW_ASYM_ACQ][15:8];

    c.eq.mu_shift = w[MW_EQ_CTRL][4:0];
    c.eq.leak_shift = w[MW_EQ_CTRL][12:8];
    for (int tap = 0; tap < EQ_TAPS; tap++) begin
      c.eq.tap_init[tap] = w[MW_EQ_TAP+tap][COEF_W-1:0];
    end

    c.vit.threshold = w[MW_VIT_CTRL][7:0];

    c.defect.attack_shift = w[MW_DEF_ENV][4:0];
    c.defect.decay_shift = w[MW_DEF_ENV][12:8];
    c.defect.dropout_level = w[MW_DEF_LEVEL][9:0];
    c.defect.bright_level = w[MW_DEF_LEVEL][25:16];
    c.defect.pre_guard = w[MW_DEF_GUARD][7:0];
    c.defect.post_guard = w[MW_DEF_GUARD][19:8];
    c.defect.dropout_hyst = w[MW_DEF_HYST][9:0];
    c.defect.bright_hyst = w[MW_DEF_HYST][25:16];

    c.lqc.window_shift = w[MW_LQC_CTRL][2:0];
    c.lqc.settle_windows = w[MW_LQC_CTRL][11:8];
    c.lqc.viol_limit = w[MW_LQC_CTRL][23:16];
    c.lqc.mean_limit = w[MW_LQC_LIMIT][7:0];
    c.lqc.msq_limit = w[MW_LQC_LIMIT][15:8];
    c.lqc.phase_limit = w[MW_LQC_LIMIT][23:16];
    return c;
  endfunction

  // Working-copy load controls from the registers
  typedef struct packed {
    logic load_active;
    logic switch_now;
    logic frame_switch_armed;
    mode_t pending_mode;
    logic dp_reset;
  } mode_ctrl_t;

  // Interrupt sources, one bit each in IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_FIFO_OVERFLOW = 0;
  localparam int IRQ_SWITCH_DONE = 1;
  localparam int IRQ_SWITCH_ABORTED = 2;
  localparam int IRQ_LOCK_ACQUIRED = 3;
  localparam int IRQ_LOCK_LOST = 4;
  localparam int IRQ_HOLD_EXPIRED = 5;
  localparam int IRQ_SYNC_INSERTED = 6;
  localparam int IRQ_FRAME_LOST = 7;
  localparam int IRQ_SLIP = 8;
  localparam int IRQ_DEFECT_START = 9;
  localparam int IRQ_DEFECT_END = 10;
  localparam int IRQ_NCO_CLAMP = 11;
  localparam int IRQ_ADC_CLIP = 12;
  localparam int IRQ_CAPTURE_DONE = 13;
  localparam int IRQ_QUALITY = 14;
  localparam int IRQ_CFG_REFUSED = 15;
  localparam int IRQ_QUALITY_RESTART = 16;
  localparam int IRQ_ACQ_RESTART = 17;
  localparam int IRQ_COUNT = 18;

  // Hardware events, each a one-clock pulse unless named as a level
  typedef struct packed {
    logic [LANE_W:0] adc_clip;
    logic fifo_overflow;
    logic switch_done;
    logic fe_switch;
    logic nco_clamp;
    logic lock_acquired;
    logic lock_lost;
    logic hold_expired;
    logic acq_restart;
    logic sync_found;
    logic sync_inserted;
    logic frame_lost;
    logic slip;
    logic [LANE_W:0] rll_corrections;
    logic defect_start;
    logic defect_end;
    logic capture_done;
    logic [LANE_W:0] vit_disagree;
    logic quality_fail;
    logic quality_reinit;
    logic quality_restart;
    logic cfg_refused;
  } hw_events_t;

  // Levels reported in STATUS
  typedef struct packed {
    lock_state_e lock_state;
    logic frame_locked;
    logic nco_clamped;
    logic switch_in_flight;
    logic defect_active;
    logic quality_ok;
    logic frame_confirmed;
    logic [NCO_W-1:0] nco_period;
    logic signed [FREQ_W-1:0] freq;
    bit_index_t defect_first;
    bit_index_t defect_last;
    sample_t baseline;
    logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] eq_tap;
    logic signed [VIT_LEVELS-1:0][VIT_LEVEL_W-1:0] vit_level;
  } hw_status_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
