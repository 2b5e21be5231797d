// Port widths of sw_pkg for the gate-level harnesses

// Icarus cannot elaborate sw_pkg, so its widths are written out once here. A harness signal
// that differs from the netlist port makes run_gate.sh fail, so a change in sw_pkg shows up
// as a failed run until this file follows it.

// Scalars
localparam int LANES = 4;
localparam int LANE_W = 2;
localparam int INDEX_W = 16;
localparam int ADC_W = 8;
localparam int SAMPLE_W = 10;
localparam int NCO_W = 24;
localparam int FREQ_W = 21;
localparam int KICK_W = 22;
localparam int EQ_TAPS = 11;
localparam int EQ_TAP_W = 16;
localparam int VIT_LEVELS = 10;
localparam int VIT_LEVEL_W = 10;
localparam int LOCK_STATE_W = 3;
localparam int ERROR_W = 11;
localparam int PHASE_SUM_W = 15;
localparam int AXIS_DATA_W = 32;
localparam int AXIS_USER_W = 43;
localparam int APB_ADDR_W = 16;
localparam int APB_DATA_W = 32;

// Packed structs, $bits of each type
localparam int MODE_CTRL_BITS = 6;
localparam int MODE_CFG_BITS = 771;
localparam int ADAPT_CTRL_BITS = 3;
localparam int ADC_WORD_BITS = 33;
localparam int SAMPLE_WORD_BITS = 45;
localparam int BIT_WORD_BITS = 70;
localparam int DECISION_WORD_BITS = 118;
localparam int DETECT_WORD_BITS = 30;
localparam int OUT_WORD_BITS = 76;
localparam int NCO_CTRL_BITS = 45;
localparam int SYNC_EVENT_BITS = 34;
localparam int SWITCH_REQ_BITS = 19;
localparam int VIT_MARGIN_BITS = 13;
localparam int PHASE_ERR_BITS = 13;
localparam int DEFECT_STATE_BITS = 36;
localparam int REG_REQ_BITS = 55;
localparam int REG_RSP_BITS = 33;
localparam int HW_EVENTS_BITS = 28;
localparam int HW_STATUS_BITS = 372;
localparam int DETECTOR_ERROR_BITS = 65;
localparam int TIMING_RESIDUAL_BITS = 43;
localparam int QUALITY_VERDICT_BITS = 18;
localparam int ADAPT_REINIT_BITS = 20;

// Low fields shared by the word types: the tag (active, lane, mode) in bits 4:0 and the lane
// mask of the defect or erasure flags in bits 8:5
localparam int TAG_W = 5;
localparam int MASK_LSB = TAG_W;
