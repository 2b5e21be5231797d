// Register map, capture states and internal words of the quality monitor

package sw_qmon_pkg;

  import sw_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Capture buffer geometry
  localparam int CAP_DEPTH = 1024;
  localparam int CAP_ADDR_W = 10;
  localparam int CAP_COUNT_W = CAP_ADDR_W + 1;
  localparam int CAP_WORD_W = 32;

  // Averages
  localparam int LOG2_W = 4;
  localparam int JITTER_IN_W = 2 * PHASE_ERR_W - 1;
  localparam int JITTER_SUM_W = JITTER_IN_W + 15;
  localparam int JITTER_OUT_W = 24;
  localparam int MARGIN_SUM_W = VIT_MARGIN_W + 15;
  localparam int WINDOW_COUNT_W = 16;

  // Histograms
  localparam int HIST_BINS = 15;
  localparam int RUN_W = 4;
  localparam int HIST_COUNT_W = 32;
  localparam int HIST_INC_W = 2;

  // Register offsets inside the monitor range
  localparam logic [APB_ADDR_W-1:0] ADDR_QM_CTRL = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] ADDR_QM_JITTER = 16'h0504;
  localparam logic [APB_ADDR_W-1:0] ADDR_QM_MARGIN = 16'h0508;
  localparam logic [APB_ADDR_W-1:0] ADDR_QM_STATUS = 16'h050C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_CTRL = 16'h0510;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_STATUS = 16'h0514;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_MARK = 16'h0580;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_SPACE = 16'h05C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_WINDOW = 16'h1000;

  // Field positions
  localparam int QM_JITTER_LOG2_LSB = 0;
  localparam int QM_MARGIN_LOG2_LSB = 8;
  localparam int QM_CLEAR_BIT = 31;
  localparam int CAP_TAP_LSB = 0;
  localparam int CAP_TRIGGER_LSB = 4;
  localparam int CAP_PRE_COUNT_LSB = 16;
  localparam int CAP_ARM_BIT = 28;
  localparam int CAP_SOFT_TRIGGER_BIT = 29;
  localparam int CAP_STOP_BIT = 30;
  localparam int CAP_STATUS_TRIGGERED_BIT = 2;
  localparam int CAP_STATUS_COUNT_LSB = 16;

  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    CAP_IDLE      = 2'd0,
    CAP_ARMED     = 2'd1,
    CAP_TRIGGERED = 2'd2,
    CAP_DONE      = 2'd3
  } cap_state_e;

  typedef enum logic [2:0] {
    TAP_ADC       = 3'd0,
    TAP_FRONT_END = 3'd1,
    TAP_INTERP    = 3'd2,
    TAP_EQUALIZER = 3'd3,
    TAP_DECISIONS = 3'd4
  } cap_tap_e;

  typedef enum logic [1:0] {
    TRIGGER_SOFT      = 2'd0,
    TRIGGER_DEFECT    = 2'd1,
    TRIGGER_LOCK_LOSS = 2'd2,
    TRIGGER_SLIP      = 2'd3
  } cap_trigger_e;

  // Capture settings held in CAP_CTRL
  typedef struct packed {
    logic [CAP_ADDR_W-1:0] pre_count;
    cap_trigger_e trigger;
    logic [2:0] tap;
  } cap_cfg_t;

  // Capture commands of one CAP_CTRL write
  typedef struct packed {
    logic arm;
    logic soft_trigger;
    logic stop;
  } cap_cmd_t;

  // Window request from the register decode
  typedef struct packed {
    logic setup;
    logic access;
    logic write;
    logic [CAP_ADDR_W-1:0] word;
  } window_req_t;

  // Capture status for CAP_STATUS
  typedef struct packed {
    cap_state_e state;
    logic triggered;
    logic [CAP_COUNT_W-1:0] count;
  } cap_status_t;

  // One run closed by a bit
  typedef struct packed {
    logic valid;
    logic mark;
    logic [RUN_W-1:0] length;
  } run_event_t;

  typedef logic [HIST_BINS-1:0][HIST_COUNT_W-1:0] hist_bins_t;

endpackage
