// Types shared inside the timing loop

package sw_tl_pkg;

  import sw_pkg::*;

  localparam int ERR_W = SAMPLE_W + 1;
  localparam int ESUM_W = ERR_W + 2;
  localparam int CNT3_W = 3;
  localparam int DELTA_W = FREQ_W + 1;
  localparam int FD1_ACC_W = 12;
  localparam int HOLD_BITS_W = 17;
  localparam int SUM_W = 40;
  localparam int FD2_DS_W = 24;
  localparam int FD2_DS_SHIFT = 12;
  localparam int FD2_AVG_SHIFT = 11;
  localparam int DIST_W = INDEX_W + 1;
  // Detection latency of the defect detector in decision words. The integrator is
  // restored from its value this many words before the word that enters HOLD.
  localparam int DEFECT_DETECT_WORDS = 16;
  localparam int RUN_LEN_W = 5;
  localparam int BALANCE_W = 11;
  localparam int LOCK_SLIP_LIMIT = 2;
  // A window that passes by less than this was often lost again at the first loss window
  localparam int LOCK_MARGIN = 8;
  localparam int TRACK_SETTLE_WORDS = 16;
  // Failed lock windows in one stay in PHASE_ACQ before the loop returns to FREQ_ACQ
  localparam int PHASE_ACQ_TRIES = 4;
  localparam int TRIES_W = $clog2(PHASE_ACQ_TRIES + 1);

  // Pairing of mark and space violations. PAIRS_PER_WORD keeps the paired counts of a
  // word within LANES, and the leak keeps single violations from noise from adding up.
  localparam int UNPAIRED_W = 5;
  localparam int UNPAIRED_MAX = 15;
  localparam int PAIRS_PER_WORD = 2;
  localparam int UNPAIRED_LEAK_WORDS = 16;
  localparam int OFFSET_LIMIT = 8;
  localparam int LEAK_W = $clog2(UNPAIRED_LEAK_WORDS);

  // Working copy of the mode fields the loop uses
  typedef struct packed {
    tl_cfg_t tl;
    logic [15:0] frame_len;
  } tl_work_t;

  // One processed decision word, from the detector stage to the filter and state machine
  typedef struct packed {
    logic valid;
    logic hold_req;
    logic held;
    logic signed [ESUM_W-1:0] error_sum;
    logic [CNT3_W-1:0] transitions;
    logic [CNT3_W-1:0] short_runs;
    logic [CNT3_W-1:0] long_runs;
    logic [CNT3_W-1:0] slow_slips;
    logic [CNT3_W-1:0] fast_slips;
    logic [CNT3_W-1:0] big_errors;
    logic [CNT3_W-1:0] poor_errors;
    logic offset;
    logic sync_found;
    logic sync_first;
    logic [INDEX_W-1:0] sync_distance;
    logic frame_lost;
  } tl_meas_t;

endpackage
