// APB4 register block with the four mode tables, switch control, counters and interrupts.
// The address is taken into a register in the setup phase and every decode works from it.
// Control registers act at the edge that ends the access phase. A mode-word write is posted:
// the merged word is registered there and clamped and stored one clock later, and the
// decoded active and pending entries leave from their own flops.

module sw_regs
  import sw_pkg::*;
(
    input logic clk_i,
    // Assertions with $past sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    input hw_events_t events_i,
    input hw_status_t status_i,

    // Quality monitor and capture window
    output reg_req_t qmon_req_o,
    input  reg_rsp_t qmon_rsp_i,

    output adapt_ctrl_t adapt_ctrl_o,

    output mode_ctrl_t mode_ctrl_o,
    output mode_cfg_t  cfg_active_o,
    output mode_cfg_t  cfg_pending_o,
    output logic       irq_o
);

  `include "sw_assert.svh"

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // Constants
  localparam word_t ID_VALUE = 32'h5357_5052;
  localparam word_t VERSION_VALUE = 32'h0001_0000;

  localparam int WIDE_W = 48;
  localparam int HIGH_W = WIDE_W - APB_DATA_W;
  localparam int EVENT_W = LANE_W + 1;

  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_VERSION = 16'h0004;
  localparam addr_t ADDR_CTRL = 16'h0008;
  localparam addr_t ADDR_MODE_CTRL = 16'h000C;
  localparam addr_t ADDR_MODE_STATUS = 16'h0010;
  localparam addr_t ADDR_STATUS = 16'h0014;
  localparam addr_t ADDR_NCO_PERIOD = 16'h0018;
  localparam addr_t ADDR_FREQ = 16'h001C;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0020;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0024;
  localparam addr_t ADDR_CNT_CTRL = 16'h0030;
  localparam addr_t ADDR_CNT_ADC_CLIP_LO = 16'h0040;
  localparam addr_t ADDR_CNT_ADC_CLIP_HI = 16'h0044;
  localparam addr_t ADDR_CNT_RLL_CORR_LO = 16'h0048;
  localparam addr_t ADDR_CNT_RLL_CORR_HI = 16'h004C;
  localparam addr_t ADDR_CNT_FIFO_OVERFLOW = 16'h0050;
  localparam addr_t ADDR_CNT_SYNC_FOUND = 16'h0054;
  localparam addr_t ADDR_CNT_SYNC_INSERTED = 16'h0058;
  localparam addr_t ADDR_CNT_SLIP = 16'h005C;
  localparam addr_t ADDR_CNT_FRAME_LOST = 16'h0060;
  localparam addr_t ADDR_CNT_LOCK_LOST = 16'h0064;
  localparam addr_t ADDR_ADAPT_CTRL = 16'h0028;
  localparam addr_t ADDR_CNT_DEFECT = 16'h0068;
  localparam addr_t ADDR_CNT_VIT_DIS_LO = 16'h0070;
  localparam addr_t ADDR_CNT_VIT_DIS_HI = 16'h0074;
  localparam addr_t ADDR_CNT_QUALITY_FAIL = 16'h0078;
  localparam addr_t ADDR_CNT_QUALITY_REINIT = 16'h007C;
  localparam addr_t ADDR_DEFECT_LAST = 16'h0080;
  localparam addr_t ADDR_BASELINE = 16'h0084;
  localparam addr_t ADDR_CNT_QUALITY_RESTART = 16'h0088;
  localparam addr_t ADDR_CNT_ACQ_RESTART = 16'h008C;
  localparam addr_t ADDR_EQ_TAP = 16'h00A0;
  localparam addr_t ADDR_VIT_LEVEL = 16'h00D0;

  localparam addr_t QMON_FIRST = 16'h0500;
  localparam addr_t QMON_LAST = 16'h05FF;
  localparam addr_t CAPTURE_FIRST = 16'h1000;
  localparam addr_t CAPTURE_LAST = 16'h1FFF;

  localparam addr_t MODE_FIRST = 16'h0100;
  localparam addr_t MODE_LAST = 16'h04FF;

  localparam int MODE_CTRL_ARM_BIT = 8;
  localparam int MODE_CTRL_NOW_BIT = 9;

  function automatic mode_words_t build_word_masks();
    mode_words_t masks;
    for (int word = 0; word < MODE_WORDS; word++) begin
      masks[word] = mode_word_mask(word);
    end
    return masks;
  endfunction

  localparam mode_words_t WORD_MASK = build_word_masks();

  // Entry 0 loads at reset without a check, so every entry resets inside the safe region
  function automatic mode_words_t build_entry_reset();
    mode_words_t words;
    words = '0;
    words[MW_SYNC_MASK] = '1;
    words[MW_FRAMER_CTRL][5:0] = 6'd32;
    words[MW_ASYM_CTRL][12:8] = 5'(ASYM_CROSS_SHIFT_MIN);
    words[MW_EQ_CTRL][4:0] = 5'(EQ_MU_SHIFT_MIN);
    words[MW_DEF_LEVEL][9:0] = 10'(DEF_DROPOUT_LEVEL_MIN);
    words[MW_DEF_LEVEL][25:16] = 10'(DEF_BRIGHT_LEVEL_MIN);
    words[MW_DEF_GUARD][7:0] = 8'(DEF_PRE_GUARD_MIN);
    words[MW_DEF_GUARD][19:8] = 12'(DEF_POST_GUARD_MIN);
    words[MW_DEF_HYST][9:0] = 10'(DEF_DROPOUT_HYST_MIN);
    words[MW_DEF_HYST][25:16] = 10'(DEF_BRIGHT_HYST_MIN);
    words[MW_LQC_CTRL][2:0] = 3'(LQC_WINDOW_SHIFT_MIN);
    words[MW_LQC_CTRL][11:8] = 4'(LQC_SETTLE_MIN);
    words[MW_LQC_LIMIT][7:0] = 8'd1;
    words[MW_LQC_LIMIT][15:8] = 8'd1;
    words[MW_LQC_LIMIT][23:16] = 8'd1;
    words[MW_TL_ACQ][15:0] = 16'(ACQ_TIMEOUT_MIN);
    return words;
  endfunction

  localparam mode_words_t ENTRY_RESET = build_entry_reset();

  // Single-field clamps
  function automatic logic [7:0] limit(logic [7:0] value, logic [7:0] low, logic [7:0] high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  localparam logic signed [SAMPLE_W-1:0] BRIGHT_MIN = SAMPLE_W'(DEF_BRIGHT_LEVEL_MIN);
  localparam logic signed [SAMPLE_W-1:0] BRIGHT_MAX = SAMPLE_W'(DEF_BRIGHT_LEVEL_MAX);

  function automatic logic [SAMPLE_W-1:0] limit_bright(logic signed [SAMPLE_W-1:0] value);
    if (value < BRIGHT_MIN) return BRIGHT_MIN;
    if (value > BRIGHT_MAX) return BRIGHT_MAX;
    return value;
  endfunction

  // A baseline shift of 0 turns the digital-sum term off and is safe, so only 1 to 7 move
  function automatic logic [4:0] limit_baseline(logic [4:0] value);
    if (value != '0 && value < 5'(ASYM_BASELINE_SHIFT_MIN)) return 5'(ASYM_BASELINE_SHIFT_MIN);
    return value;
  endfunction

  function automatic logic [SAMPLE_W-1:0] at_least(logic [SAMPLE_W-1:0] value,
                                                   logic [SAMPLE_W-1:0] low);
    return (value < low) ? low : value;
  endfunction

  function automatic word_t clamp_word(logic [5:0] word, word_t value);
    word_t clamped;
    clamped = value;
    if (32'(word) == MW_ASYM_CTRL) begin
      clamped[4:0] = limit_baseline(value[4:0]);
      clamped[12:8] =
          5'(limit(8'(value[12:8]), 8'(ASYM_CROSS_SHIFT_MIN), 8'(ASYM_CROSS_SHIFT_MAX)));
    end
    if (32'(word) == MW_EQ_CTRL) begin
      clamped[4:0] = 5'(limit(8'(value[4:0]), 8'(EQ_MU_SHIFT_MIN), 8'd31));
    end
    if (32'(word) == MW_DEF_ENV) begin
      clamped[12:8] = (value[12:8] > 5'(DEF_DECAY_SHIFT_MAX)) ? 5'(DEF_DECAY_SHIFT_MAX) : value[12:8];
    end
    if (32'(word) == MW_DEF_LEVEL) begin
      clamped[9:0]   = at_least(value[9:0], 10'(DEF_DROPOUT_LEVEL_MIN));
      clamped[25:16] = limit_bright(value[25:16]);
    end
    if (32'(word) == MW_DEF_GUARD) begin
      clamped[7:0] = (value[7:0] < 8'(DEF_PRE_GUARD_MIN)) ? 8'(DEF_PRE_GUARD_MIN) : value[7:0];
      clamped[19:8] = (value[19:8] < 12'(DEF_POST_GUARD_MIN)) ? 12'(DEF_POST_GUARD_MIN) : value[19:8];
    end
    if (32'(word) == MW_TL_GAIN) begin
      clamped[20:16] = 5'(limit(8'(value[20:16]), 8'd0, 8'(TL_KP_TRACK_MAX)));
    end
    if (32'(word) == MW_TL_LOSS) begin
      clamped[7:0]   = limit(value[7:0], 8'd0, 8'(TL_LOSS_VIOL_LIMIT_MAX));
      clamped[15:8]  = limit(value[15:8], 8'd0, 8'(TL_LOSS_WINDOW_MAX));
      clamped[23:16] = limit(value[23:16], 8'd0, 8'(TL_LOSS_PHASE_LEVEL_MAX));
    end
    if (32'(word) == MW_DEF_HYST) begin
      clamped[9:0]   = at_least(value[9:0], 10'(DEF_DROPOUT_HYST_MIN));
      clamped[25:16] = at_least(value[25:16], 10'(DEF_BRIGHT_HYST_MIN));
    end
    if (32'(word) == MW_LQC_CTRL) begin
      clamped[2:0]  = 3'(limit(8'(value[2:0]), 8'(LQC_WINDOW_SHIFT_MIN), 8'(LQC_WINDOW_SHIFT_MAX)));
      clamped[11:8] = 4'(limit(8'(value[11:8]), 8'(LQC_SETTLE_MIN), 8'd15));
    end
    if (32'(word) == MW_LQC_LIMIT) begin
      clamped[7:0]   = limit(value[7:0], 8'd1, 8'(LQC_MEAN_LIMIT_MAX));
      clamped[15:8]  = limit(value[15:8], 8'd1, 8'(LQC_MSQ_LIMIT_MAX));
      clamped[23:16] = limit(value[23:16], 8'd1, 8'(LQC_PHASE_LIMIT_MAX));
    end
    if (32'(word) == MW_TL_ACQ && value[15:0] < 16'(ACQ_TIMEOUT_MIN)) begin
      clamped[15:0] = 16'(ACQ_TIMEOUT_MIN);
    end
    return clamped;
  endfunction

  // Adder tree, so that the count is five small adders deep
  function automatic logic [5:0] count_ones(logic [APB_DATA_W-1:0] bits);
    logic [15:0][1:0] pairs;
    logic [ 7:0][2:0] quads;
    logic [ 3:0][3:0] octets;
    logic [ 1:0][4:0] halves;
    for (int pair = 0; pair < 16; pair++) begin
      pairs[pair] = 2'(bits[2*pair]) + 2'(bits[2*pair+1]);
    end
    for (int quad = 0; quad < 8; quad++) begin
      quads[quad] = 3'(pairs[2*quad]) + 3'(pairs[2*quad+1]);
    end
    for (int octet = 0; octet < 4; octet++) begin
      octets[octet] = 4'(quads[2*octet]) + 4'(quads[2*octet+1]);
    end
    for (int half = 0; half < 2; half++) begin
      halves[half] = 5'(octets[2*half]) + 5'(octets[2*half+1]);
    end
    return 6'(halves[0]) + 6'(halves[1]);
  endfunction

  // Joint rules: enough sync care bits for the tolerance, violation limit within the window
  function automatic logic rules_hold(word_t sync_mask, logic [5:0] sync_len, logic [3:0] tolerance,
                                      logic [2:0] window_shift, logic [7:0] viol_limit);
    logic [APB_DATA_W-1:0] care;
    logic [7:0] care_count;
    logic [7:0] care_needed;
    for (int position = 0; position < APB_DATA_W; position++) begin
      care[position] = sync_mask[position] && 6'(position) < sync_len;
    end
    care_count  = 8'(count_ones(care));
    care_needed = {5'(tolerance) + 5'd1, 3'd0};
    return care_count >= care_needed && 9'(viol_limit) <= 9'd1 << window_shift;
  endfunction

  // Joint rule on the Viterbi target: b at least a, and a peak 2a + b (PR(a,b,a)) or
  // 2a + 2b (PR(a,b,b,a)) inside the level range and clear of the metric's resolution
  function automatic logic levels_hold(logic target, logic viterbi, logic [8:0] level_a,
                                       logic [8:0] level_b);
    logic [10:0] peak;
    peak = (11'(level_a) << 1) + (target ? 11'(level_b) << 1 : 11'(level_b));
    return !viterbi || (level_b >= level_a && peak >= 11'(VIT_PEAK_MIN)
        && peak <= 11'(VIT_PEAK_MAX));
  endfunction

  // Only the rule fields of each word are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rules_hold_words(word_t sync_mask, word_t framer_ctrl, word_t lqc_ctrl,
                                            word_t detect_ctrl, word_t pr_levels);
    logic framing_ok;
    logic levels_ok;
    framing_ok =
        rules_hold(sync_mask, framer_ctrl[5:0], framer_ctrl[11:8], lqc_ctrl[2:0], lqc_ctrl[23:16]);
    levels_ok = levels_hold(detect_ctrl[0], detect_ctrl[3], pr_levels[8:0], pr_levels[24:16]);
    return framing_ok && levels_ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic entry_safe(mode_words_t words);
    return rules_hold_words(
        words[MW_SYNC_MASK],
        words[MW_FRAMER_CTRL],
        words[MW_LQC_CTRL],
        words[MW_DETECT_CTRL],
        words[MW_PR_LEVELS]
    );
  endfunction

  // State
  mode_words_t [MODES-1:0] entry_q;
  mode_words_t [MODES-1:0] entry_d;
  mode_cfg_t cfg_active_q;
  mode_cfg_t cfg_pending_q;
  mode_t active_d;
  mode_t next_mode_d;
  logic [MODES-1:0] safe_q;
  mode_t active_q;
  mode_t next_mode_q;
  logic armed_q;
  logic in_flight_q;
  logic dp_reset_q;
  logic dp_reset_prev_q;
  logic first_clock_q;
  logic apply_next_q;
  logic [IRQ_COUNT-1:0] irq_status_q;
  logic [IRQ_COUNT-1:0] irq_enable_q;
  logic irq_q;
  hw_status_t status_q;
  adapt_ctrl_t adapt_ctrl_q;

  // APB decode
  logic access;
  logic complete;
  logic ready;
  logic captured_q;
  logic out_of_reset_q;
  addr_t addr_q;
  reg_req_t qmon_req_q;
  reg_rsp_t qmon_rsp_q;
  logic write_access;
  logic read_access;
  word_t byte_mask;
  logic is_global;
  logic is_mode;
  logic is_qmon;
  logic is_eq_tap;
  logic is_vit_level;
  logic [5:0] tap_offset;
  logic [5:0] level_offset;
  logic [3:0] tap_index;
  logic [3:0] level_index;
  mode_t addr_mode;
  logic [5:0] addr_word;
  logic [MODES-1:0] read_mode_q;
  logic [MODE_WORDS-1:0] read_word_q;
  word_t [MODES-1:0] mode_column;
  logic global_hit;
  logic global_read_only;
  word_t global_rdata;
  word_t mode_rdata;
  logic mode_word_mapped;
  logic address_error;
  logic write_refused;
  logic error;
  logic accepted_write;
  logic accepted_read;

  // Mode control decode
  mode_t written_next_mode;
  logic arm_command;
  logic now_command;
  logic decim_differs;
  logic mode_ctrl_refused;
  logic pending_entry_locked;
  logic switch_unsafe;
  logic release_unsafe;
  logic cfg_refused;

  // Register updates
  logic write_ctrl;
  logic write_mode_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_cnt_ctrl;
  logic write_adapt_ctrl;
  logic write_entry;
  logic entry_write_q;
  mode_t write_mode_q;
  logic [5:0] write_word_q;
  word_t merged_q;
  word_t written_word;
  logic dp_reset_d;
  logic arm_accepted;
  logic now_accepted;
  logic switch_aborted;
  logic switch_completed;
  logic counter_clear;
  logic [IRQ_COUNT-1:0] irq_set;
  logic [IRQ_COUNT-1:0] irq_clear;

  // Counters
  word_t clip_count;
  logic [HIGH_W-1:0] clip_high;
  word_t rll_count;
  logic [HIGH_W-1:0] rll_high;
  word_t overflow_count;
  word_t sync_found_count;
  word_t sync_inserted_count;
  word_t slip_count;
  word_t frame_lost_count;
  word_t lock_lost_count;
  word_t defect_count;
  word_t vit_dis_count;
  logic [HIGH_W-1:0] vit_dis_high;
  word_t quality_fail_count;
  word_t quality_reinit_count;
  word_t quality_restart_count;
  word_t acq_restart_count;

  assign access = psel_i && penable_i;
  assign complete = access && ready;
  assign write_access = complete && pwrite_i;
  assign read_access = complete && !pwrite_i;

  // Address capture. A transfer whose setup phase fell in reset is captured in its first
  // access clock instead, and that clock becomes a wait state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      out_of_reset_q <= 1'b0;
      addr_q <= '0;
      read_mode_q <= '0;
      read_word_q <= MODE_WORDS'(1);
    end else begin
      captured_q <= psel_i && !complete;
      out_of_reset_q <= 1'b1;
      if (psel_i && !captured_q) begin
        addr_q <= paddr_i;
        read_mode_q <= mode_select(paddr_i);
        read_word_q <= MODE_WORDS'(1) << paddr_i[7:2];
      end
    end
  end

  // One-hot entry of a mode address, none for any other address
  function automatic logic [MODES-1:0] mode_select(addr_t address);
    logic [MODES-1:0] select;
    select = '0;
    if (address >= MODE_FIRST && address <= MODE_LAST) begin
      select[mode_t'(address[10:8]-3'd1)] = 1'b1;
    end
    return select;
  endfunction

  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{pstrb_i[lane]}};
    end
  end

  assign is_global = addr_q[APB_ADDR_W-1:8] == '0;
  assign is_mode   = addr_q >= MODE_FIRST && addr_q <= MODE_LAST;
  assign addr_mode = mode_t'(addr_q[10:8] - 3'd1);
  assign addr_word = addr_q[7:2];

  function automatic logic in_monitor_range(addr_t address);
    return (address >= QMON_FIRST && address <= QMON_LAST)
        || (address >= CAPTURE_FIRST && address <= CAPTURE_LAST);
  endfunction

  assign is_qmon = in_monitor_range(addr_q);

  // Equalizer taps and Viterbi levels, one read-only word each
  assign tap_offset = addr_word - ADDR_EQ_TAP[7:2];
  assign level_offset = addr_word - ADDR_VIT_LEVEL[7:2];
  assign tap_index = tap_offset[3:0];
  assign level_index = level_offset[3:0];
  assign is_eq_tap = addr_word >= ADDR_EQ_TAP[7:2] && 32'(tap_offset) < EQ_TAPS;
  assign is_vit_level = addr_word >= ADDR_VIT_LEVEL[7:2] && 32'(level_offset) < VIT_LEVELS;

  // Global register read mux
  always_comb begin
    global_hit = 1'b1;
    global_read_only = 1'b1;
    global_rdata = '0;
    unique case (addr_q[7:0])
      ADDR_ID[7:0]: global_rdata = ID_VALUE;
      ADDR_VERSION[7:0]: global_rdata = VERSION_VALUE;
      ADDR_CTRL[7:0]: begin
        global_read_only = 1'b0;
        global_rdata[0]  = dp_reset_q;
      end
      ADDR_MODE_CTRL[7:0]: begin
        global_read_only = 1'b0;
        global_rdata[MODE_W-1:0] = next_mode_q;
      end
      ADDR_MODE_STATUS[7:0]: begin
        global_rdata[MODE_W-1:0] = active_q;
        global_rdata[8] = armed_q;
        global_rdata[9] = in_flight_q;
      end
      ADDR_STATUS[7:0]: begin
        global_rdata[2:0] = status_q.lock_state;
        global_rdata[4]   = status_q.frame_locked;
        global_rdata[5]   = status_q.nco_clamped;
        global_rdata[6]   = status_q.defect_active;
        global_rdata[7]   = status_q.quality_ok;
        global_rdata[8]   = status_q.frame_confirmed;
      end
      ADDR_NCO_PERIOD[7:0]: global_rdata[NCO_W-1:0] = status_q.nco_period;
      ADDR_FREQ[7:0]: global_rdata = word_t'(status_q.freq);
      ADDR_IRQ_STATUS[7:0]: begin
        global_read_only = 1'b0;
        global_rdata[IRQ_COUNT-1:0] = irq_status_q;
      end
      ADDR_IRQ_ENABLE[7:0]: begin
        global_read_only = 1'b0;
        global_rdata[IRQ_COUNT-1:0] = irq_enable_q;
      end
      ADDR_CNT_CTRL[7:0]: global_read_only = 1'b0;
      ADDR_CNT_ADC_CLIP_LO[7:0]: global_rdata = clip_count;
      ADDR_CNT_ADC_CLIP_HI[7:0]: global_rdata[HIGH_W-1:0] = clip_high;
      ADDR_CNT_RLL_CORR_LO[7:0]: global_rdata = rll_count;
      ADDR_CNT_RLL_CORR_HI[7:0]: global_rdata[HIGH_W-1:0] = rll_high;
      ADDR_CNT_FIFO_OVERFLOW[7:0]: global_rdata = overflow_count;
      ADDR_CNT_SYNC_FOUND[7:0]: global_rdata = sync_found_count;
      ADDR_CNT_SYNC_INSERTED[7:0]: global_rdata = sync_inserted_count;
      ADDR_CNT_SLIP[7:0]: global_rdata = slip_count;
      ADDR_CNT_FRAME_LOST[7:0]: global_rdata = frame_lost_count;
      ADDR_CNT_LOCK_LOST[7:0]: global_rdata = lock_lost_count;
      ADDR_ADAPT_CTRL[7:0]: begin
        global_read_only = 1'b0;
        global_rdata[$bits(adapt_ctrl_t)-1:0] = adapt_ctrl_q;
      end
      ADDR_CNT_DEFECT[7:0]: global_rdata = defect_count;
      ADDR_CNT_VIT_DIS_LO[7:0]: global_rdata = vit_dis_count;
      ADDR_CNT_VIT_DIS_HI[7:0]: global_rdata[HIGH_W-1:0] = vit_dis_high;
      ADDR_CNT_QUALITY_FAIL[7:0]: global_rdata = quality_fail_count;
      ADDR_CNT_QUALITY_REINIT[7:0]: global_rdata = quality_reinit_count;
      ADDR_CNT_QUALITY_RESTART[7:0]: global_rdata = quality_restart_count;
      ADDR_DEFECT_LAST[7:0]: global_rdata = {status_q.defect_last, status_q.defect_first};
      ADDR_BASELINE[7:0]: global_rdata = word_t'(status_q.baseline);
      ADDR_CNT_ACQ_RESTART[7:0]: global_rdata = acq_restart_count;
      default: begin
        if (is_eq_tap) begin
          global_rdata = word_t'($signed(status_q.eq_tap[tap_index]));
        end else if (is_vit_level) begin
          global_rdata = word_t'($signed(status_q.vit_level[level_index]));
        end else begin
          global_hit = 1'b0;
        end
      end
    endcase
  end

  // Mode-word read as an AND-OR over one-hot selects decoded in the setup phase. A binary
  // select here drove thousands of multiplexer pins from each address bit, and its buffer
  // tree set the path to prdata_o.
  for (genvar mode = 0; mode < MODES; mode++) begin : g_mode_read
    for (genvar position = 0; position < APB_DATA_W; position++) begin : g_bit
      logic [MODE_WORDS-1:0] column;
      for (genvar word = 0; word < MODE_WORDS; word++) begin : g_word
        assign column[word] = entry_q[mode][word][position];
      end
      assign mode_column[mode][position] = |(column & read_word_q);
    end
  end

  always_comb begin
    mode_rdata = '0;
    for (int mode = 0; mode < MODES; mode++) begin
      mode_rdata = mode_rdata | (mode_column[mode] & {APB_DATA_W{read_mode_q[mode]}});
    end
  end

  assign mode_word_mapped = WORD_MASK[addr_word] != '0;

  // Mode control checks
  assign written_next_mode = pstrb_i[0] ? pwdata_i[MODE_W-1:0] : next_mode_q;
  assign arm_command = pstrb_i[1] && pwdata_i[MODE_CTRL_ARM_BIT];
  assign now_command = pstrb_i[1] && pwdata_i[MODE_CTRL_NOW_BIT];
  assign decim_differs =
      entry_q[written_next_mode][MW_FE_CTRL][17:16] != entry_q[active_q][MW_FE_CTRL][17:16];

  assign mode_ctrl_refused = armed_q
      || (arm_command && now_command)
      || (arm_command && dp_reset_q)
      || (arm_command && decim_differs);
  assign pending_entry_locked = armed_q && addr_mode == next_mode_q;

  // Joint rules, read from the per-entry flags so that no popcount sits in this path
  assign switch_unsafe = (arm_command || now_command) && !safe_q[written_next_mode];
  assign release_unsafe = pstrb_i[0] && !pwdata_i[0] && dp_reset_q && !safe_q[active_q];
  assign cfg_refused = write_access
      && ((addr_q == ADDR_MODE_CTRL && !mode_ctrl_refused && switch_unsafe)
          || (addr_q == ADDR_CTRL && release_unsafe));

  // Error response, split so that reads and mode-word writes do not wait for the control
  // register checks, which depend on the write data and strobes
  always_comb begin
    address_error = 1'b0;
    if (addr_q[1:0] != 2'b00) begin
      address_error = 1'b1;
    end else if (is_global) begin
      address_error = !global_hit;
    end else if (is_mode) begin
      address_error = !mode_word_mapped;
    end else if (is_qmon) begin
      address_error = qmon_rsp_q.error;
    end else begin
      address_error = 1'b1;
    end
  end

  always_comb begin
    write_refused = 1'b0;
    if (is_global) begin
      if (global_read_only) begin
        write_refused = 1'b1;
      end else if (addr_q == ADDR_MODE_CTRL && (mode_ctrl_refused || switch_unsafe)) begin
        write_refused = 1'b1;
      end else if (addr_q == ADDR_CTRL && release_unsafe) begin
        write_refused = 1'b1;
      end
    end else if (is_mode) begin
      write_refused = pending_entry_locked;
    end
  end

  assign error = address_error || (pwrite_i && write_refused);

  assign accepted_write = write_access && !error;
  assign accepted_read = read_access && !address_error;

  // A monitor access waits in the monitor's setup and access clocks, so that its request and
  // its answer each cross between the units from a flop. out_of_reset_q keeps every APB
  // output low in reset, so that a transfer during reset gets neither data nor an error.
  assign ready = out_of_reset_q && !qmon_req_q.setup && !qmon_req_q.access
      && (captured_q || !penable_i);

  assign pready_o = ready;
  assign pslverr_o = complete && error;
  assign prdata_o = !accepted_read ? '0
      : is_mode ? mode_rdata
      : is_qmon ? qmon_rsp_q.rdata
      : global_rdata;

  // Monitor request, setup in the clock after the capture and access in the one after that.
  // The answer is taken at the end of the monitor's access clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qmon_req_q <= '0;
      qmon_rsp_q <= '0;
    end else begin
      if (qmon_req_q.access) begin
        qmon_rsp_q <= qmon_rsp_i;
      end
      qmon_req_q.setup  <= psel_i && !captured_q && in_monitor_range(paddr_i);
      qmon_req_q.access <= qmon_req_q.setup && psel_i && penable_i;
      if (psel_i && !captured_q) begin
        qmon_req_q.write <= pwrite_i;
        qmon_req_q.addr  <= paddr_i;
        qmon_req_q.wdata <= pwdata_i;
        qmon_req_q.strb  <= pstrb_i;
      end
    end
  end

  assign qmon_req_o = qmon_req_q;

  // Write strobes
  assign write_ctrl = accepted_write && addr_q == ADDR_CTRL;
  assign write_mode_ctrl = accepted_write && addr_q == ADDR_MODE_CTRL;
  assign write_irq_status = accepted_write && addr_q == ADDR_IRQ_STATUS;
  assign write_irq_enable = accepted_write && addr_q == ADDR_IRQ_ENABLE;
  assign write_cnt_ctrl = accepted_write && addr_q == ADDR_CNT_CTRL;
  assign write_adapt_ctrl = accepted_write && addr_q == ADDR_ADAPT_CTRL && pstrb_i[0];
  assign write_entry = write_access && is_mode && !address_error && !pending_entry_locked;

  assign dp_reset_d = write_ctrl && pstrb_i[0] ? pwdata_i[0] : dp_reset_q;
  assign arm_accepted = write_mode_ctrl && arm_command;
  assign now_accepted = write_mode_ctrl && now_command;
  assign counter_clear = write_cnt_ctrl && pstrb_i[0] && pwdata_i[0];

  // Once the front end has passed B the media is in the new format, so a soft reset
  // from then on completes the switch instead of cancelling it. A soft reset before
  // that wins over a switch_done in the same clock.
  logic soft_reset_start;
  logic fe_passed_q;

  assign soft_reset_start = dp_reset_d && !dp_reset_q;
  assign switch_aborted = armed_q && soft_reset_start && !fe_passed_q;
  assign switch_completed = armed_q && (events_i.switch_done || (soft_reset_start && fe_passed_q))
      && !switch_aborted;

  // Posted mode-word write. The byte merge is done in the access clock, and the clamp, the
  // store and the safe flag one clock later. No access can end in that clock, so every
  // read and every check sees the stored word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_write_q <= 1'b0;
      write_mode_q <= '0;
      write_word_q <= '0;
      merged_q <= '0;
    end else begin
      entry_write_q <= write_entry;
      if (write_entry) begin
        write_mode_q <= addr_mode;
        write_word_q <= addr_word;
        merged_q <= ((mode_rdata & ~byte_mask) | (pwdata_i & byte_mask)) & WORD_MASK[addr_word];
      end
    end
  end

  assign written_word = clamp_word(write_word_q, merged_q);

  always_comb begin
    entry_d = entry_q;
    if (entry_write_q) begin
      entry_d[write_mode_q][write_word_q] = written_word;
    end
    for (int mode = 0; mode < MODES; mode++) begin
      entry_d[mode] = entry_d[mode] & WORD_MASK;
    end
  end

  // Every bit outside the word masks gets a constant 0, so synthesis keeps only real fields.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= {MODES{ENTRY_RESET}};
    end else begin
      entry_q <= entry_d;
    end
  end

  // Safe flag of the written entry, from the five words the rules read as they will be
  // stored. Only the written word goes through a clamp, and the other four come straight
  // from the entry, which keeps the popcount path within the clock.
  function automatic word_t next_word(int word, mode_words_t stored);
    word_t value;
    value = stored[word];
    if (32'(write_word_q) == word) begin
      value = clamp_word(write_word_q, merged_q);
    end
    return value;
  endfunction

  mode_words_t written_entry;
  word_t next_sync_mask;
  word_t next_framer_ctrl;
  word_t next_lqc_ctrl;
  word_t next_detect_ctrl;
  word_t next_pr_levels;
  logic written_safe;

  assign written_entry = entry_q[write_mode_q];
  assign next_sync_mask = next_word(MW_SYNC_MASK, written_entry);
  assign next_framer_ctrl = next_word(MW_FRAMER_CTRL, written_entry);
  assign next_lqc_ctrl = next_word(MW_LQC_CTRL, written_entry);
  assign next_detect_ctrl = next_word(MW_DETECT_CTRL, written_entry);
  assign next_pr_levels = next_word(MW_PR_LEVELS, written_entry);
  assign written_safe = rules_hold_words(
      next_sync_mask, next_framer_ctrl, next_lqc_ctrl, next_detect_ctrl, next_pr_levels
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_q <= '1;
    end else if (entry_write_q) begin
      safe_q[write_mode_q] <= written_safe;
    end
  end

  // Switch control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      next_mode_q <= '0;
      armed_q <= 1'b0;
      in_flight_q <= 1'b0;
      apply_next_q <= 1'b0;
      fe_passed_q <= 1'b0;
      dp_reset_q <= 1'b0;
      dp_reset_prev_q <= 1'b0;
      first_clock_q <= 1'b1;
    end else begin
      next_mode_q <= next_mode_d;

      if (switch_aborted) begin
        armed_q <= 1'b0;
      end else if (switch_completed) begin
        armed_q <= 1'b0;
      end else if (arm_accepted) begin
        armed_q <= 1'b1;
      end

      // The framer holds its request only until the interpolator takes it, so the flag is
      // kept here until ARMED falls.
      if (!armed_q || switch_aborted || switch_completed) begin
        in_flight_q <= 1'b0;
      end else if (status_q.switch_in_flight) begin
        in_flight_q <= 1'b1;
      end

      active_q <= active_d;

      if (!armed_q || switch_completed) begin
        fe_passed_q <= 1'b0;
      end else if (events_i.fe_switch) begin
        fe_passed_q <= 1'b1;
      end

      apply_next_q <= now_accepted;
      dp_reset_q <= dp_reset_d;
      dp_reset_prev_q <= dp_reset_q;
      first_clock_q <= 1'b0;
    end
  end

  assign mode_ctrl_o.load_active = first_clock_q || (dp_reset_prev_q && !dp_reset_q);
  assign mode_ctrl_o.switch_now = apply_next_q && !dp_reset_q;
  assign mode_ctrl_o.frame_switch_armed = armed_q;
  assign mode_ctrl_o.pending_mode = next_mode_q;
  assign mode_ctrl_o.dp_reset = dp_reset_q;

  assign next_mode_d = write_mode_ctrl ? written_next_mode : next_mode_q;
  assign active_d = switch_completed || apply_next_q ? next_mode_q : active_q;

  // Decoded entries, loaded with the selects and entries of the next clock so that they
  // change at the same edge as the stored state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_active_q  <= mode_decode(ENTRY_RESET);
      cfg_pending_q <= mode_decode(ENTRY_RESET);
    end else begin
      cfg_active_q  <= mode_decode(entry_d[active_d]);
      cfg_pending_q <= mode_decode(entry_d[next_mode_d]);
    end
  end

  assign cfg_active_o  = cfg_active_q;
  assign cfg_pending_o = cfg_pending_q;

  // Software freeze bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adapt_ctrl_q <= '0;
    end else if (write_adapt_ctrl) begin
      adapt_ctrl_q <= pwdata_i[$bits(adapt_ctrl_t)-1:0];
    end
  end

  assign adapt_ctrl_o = adapt_ctrl_q;

  // Status sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_i;
    end
  end

  // Interrupt status
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_FIFO_OVERFLOW] = events_i.fifo_overflow;
    irq_set[IRQ_SWITCH_DONE] = switch_completed;
    irq_set[IRQ_SWITCH_ABORTED] = switch_aborted;
    irq_set[IRQ_LOCK_ACQUIRED] = events_i.lock_acquired;
    irq_set[IRQ_LOCK_LOST] = events_i.lock_lost;
    irq_set[IRQ_HOLD_EXPIRED] = events_i.hold_expired;
    irq_set[IRQ_SYNC_INSERTED] = events_i.sync_inserted;
    irq_set[IRQ_FRAME_LOST] = events_i.frame_lost;
    irq_set[IRQ_SLIP] = events_i.slip;
    irq_set[IRQ_DEFECT_START] = events_i.defect_start;
    irq_set[IRQ_DEFECT_END] = events_i.defect_end;
    irq_set[IRQ_NCO_CLAMP] = events_i.nco_clamp;
    irq_set[IRQ_ADC_CLIP] = events_i.adc_clip != '0;
    irq_set[IRQ_CAPTURE_DONE] = events_i.capture_done;
    irq_set[IRQ_QUALITY] = events_i.quality_fail;
    irq_set[IRQ_CFG_REFUSED] = cfg_refused;
    irq_set[IRQ_QUALITY_RESTART] = events_i.quality_restart;
    irq_set[IRQ_ACQ_RESTART] = events_i.acq_restart;
  end

  assign irq_clear = write_irq_status ? pwdata_i[IRQ_COUNT-1:0] & byte_mask[IRQ_COUNT-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[IRQ_COUNT-1:0])
            | (pwdata_i[IRQ_COUNT-1:0] & byte_mask[IRQ_COUNT-1:0]);
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Event counters
  sw_regs_counter #(
      .WIDTH(WIDE_W),
      .INC_W(EVENT_W),
      .LOW_W(APB_DATA_W)
  ) u_clip_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.adc_clip),
      .snapshot_i(accepted_read && addr_q == ADDR_CNT_ADC_CLIP_LO),
      .count_o   (clip_count),
      .high_o    (clip_high)
  );

  sw_regs_counter #(
      .WIDTH(WIDE_W),
      .INC_W(EVENT_W),
      .LOW_W(APB_DATA_W)
  ) u_rll_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.rll_corrections),
      .snapshot_i(accepted_read && addr_q == ADDR_CNT_RLL_CORR_LO),
      .count_o   (rll_count),
      .high_o    (rll_high)
  );

  // The 32-bit counters have no upper word to leave connected
  /* verilator lint_off PINCONNECTEMPTY */
  sw_regs_counter u_overflow_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.fifo_overflow),
      .snapshot_i(1'b0),
      .count_o   (overflow_count),
      .high_o    ()
  );

  sw_regs_counter u_sync_found_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.sync_found),
      .snapshot_i(1'b0),
      .count_o   (sync_found_count),
      .high_o    ()
  );

  sw_regs_counter u_sync_inserted_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.sync_inserted),
      .snapshot_i(1'b0),
      .count_o   (sync_inserted_count),
      .high_o    ()
  );

  sw_regs_counter u_slip_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.slip),
      .snapshot_i(1'b0),
      .count_o   (slip_count),
      .high_o    ()
  );

  sw_regs_counter u_frame_lost_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.frame_lost),
      .snapshot_i(1'b0),
      .count_o   (frame_lost_count),
      .high_o    ()
  );

  sw_regs_counter u_lock_lost_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.lock_lost),
      .snapshot_i(1'b0),
      .count_o   (lock_lost_count),
      .high_o    ()
  );

  sw_regs_counter u_defect_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.defect_start),
      .snapshot_i(1'b0),
      .count_o   (defect_count),
      .high_o    ()
  );

  sw_regs_counter u_quality_fail_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.quality_fail),
      .snapshot_i(1'b0),
      .count_o   (quality_fail_count),
      .high_o    ()
  );

  sw_regs_counter u_quality_reinit_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.quality_reinit),
      .snapshot_i(1'b0),
      .count_o   (quality_reinit_count),
      .high_o    ()
  );

  sw_regs_counter u_quality_restart_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.quality_restart),
      .snapshot_i(1'b0),
      .count_o   (quality_restart_count),
      .high_o    ()
  );

  sw_regs_counter u_acq_restart_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.acq_restart),
      .snapshot_i(1'b0),
      .count_o   (acq_restart_count),
      .high_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sw_regs_counter #(
      .WIDTH(WIDE_W),
      .INC_W(EVENT_W),
      .LOW_W(APB_DATA_W)
  ) u_vit_dis_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (counter_clear),
      .inc_i     (events_i.vit_disagree),
      .snapshot_i(accepted_read && addr_q == ADDR_CNT_VIT_DIS_LO),
      .count_o   (vit_dis_count),
      .high_o    (vit_dis_high)
  );

  // The refusal is decided here, so the shared event field stays unused
  logic unused_cfg_refused;
  assign unused_cfg_refused = events_i.cfg_refused;

  // Protocol and switch checks
`ifndef SYNTHESIS
  mode_words_t pending_entry;
  assign pending_entry = entry_q[next_mode_q];

  // MSQ_LIMIT has no upper test because LQC_MSQ_LIMIT_MAX is the largest 8-bit value, and
  // the linter rejects a comparison that is always true.
  function automatic logic fields_in_range(mode_words_t words);
    logic signed [SAMPLE_W-1:0] bright;
    logic [4:0] baseline_shift;
    logic [4:0] cross_shift;
    bright = words[MW_DEF_LEVEL][25:16];
    baseline_shift = words[MW_ASYM_CTRL][4:0];
    cross_shift = words[MW_ASYM_CTRL][12:8];
    return words[MW_EQ_CTRL][4:0] >= 5'(EQ_MU_SHIFT_MIN)
        && bright >= BRIGHT_MIN && bright <= BRIGHT_MAX
        && words[MW_DEF_ENV][12:8] <= 5'(DEF_DECAY_SHIFT_MAX)
        && words[MW_DEF_LEVEL][9:0] >= 10'(DEF_DROPOUT_LEVEL_MIN)
        && words[MW_DEF_GUARD][7:0] >= 8'(DEF_PRE_GUARD_MIN)
        && words[MW_DEF_GUARD][19:8] >= 12'(DEF_POST_GUARD_MIN)
        && words[MW_TL_GAIN][20:16] <= 5'(TL_KP_TRACK_MAX)
        && words[MW_TL_LOSS][7:0] <= 8'(TL_LOSS_VIOL_LIMIT_MAX)
        && words[MW_TL_LOSS][15:8] <= 8'(TL_LOSS_WINDOW_MAX)
        && words[MW_TL_LOSS][23:16] <= 8'(TL_LOSS_PHASE_LEVEL_MAX)
        && words[MW_DEF_HYST][9:0] >= 10'(DEF_DROPOUT_HYST_MIN)
        && words[MW_DEF_HYST][25:16] >= 10'(DEF_BRIGHT_HYST_MIN)
        && words[MW_LQC_CTRL][2:0] >= 3'(LQC_WINDOW_SHIFT_MIN)
        && words[MW_LQC_CTRL][2:0] <= 3'(LQC_WINDOW_SHIFT_MAX)
        && words[MW_LQC_CTRL][11:8] >= 4'(LQC_SETTLE_MIN)
        && words[MW_LQC_LIMIT][7:0] >= 8'd1 && words[MW_LQC_LIMIT][7:0] <= 8'(LQC_MEAN_LIMIT_MAX)
        && words[MW_LQC_LIMIT][15:8] >= 8'd1
        && words[MW_LQC_LIMIT][23:16] >= 8'd1
        && words[MW_LQC_LIMIT][23:16] <= 8'(LQC_PHASE_LIMIT_MAX)
        && (baseline_shift == '0 || baseline_shift >= 5'(ASYM_BASELINE_SHIFT_MIN))
        && cross_shift >= 5'(ASYM_CROSS_SHIFT_MIN)
        && cross_shift <= 5'(ASYM_CROSS_SHIFT_MAX);
  endfunction

  for (genvar mode = 0; mode < MODES; mode++) begin : g_entry_checks
    `SW_ASSERT(FieldsInRange_A, fields_in_range(entry_q[mode]))
    `SW_ASSERT(SafeFlagMatchesEntry_A, safe_q[mode] == entry_safe(entry_q[mode]))
  end

  `SW_ASSERT(ActiveCfgMatchesEntry_A, cfg_active_o == mode_decode(entry_q[active_q]))
  `SW_ASSERT(PendingCfgMatchesEntry_A, cfg_pending_o == mode_decode(entry_q[next_mode_q]))
`endif

  // A posted write lands in a clock in which no access ends, no working copy loads and
  // no armed switch can take the written entry
  `SW_ASSERT(PostedWriteAlone_A, entry_write_q |-> !complete && !mode_ctrl_o.load_active)
  `SW_ASSERT(PostedWriteUnused_A,
             entry_write_q |-> !mode_ctrl_o.switch_now && !(armed_q && write_mode_q == next_mode_q))
  `SW_ASSERT(
      ReadSelectMatchesAddress_A,
      read_word_q == MODE_WORDS'(1) << addr_word && read_mode_q == (is_mode ? MODES'(1) << addr_mode : '0))
  `SW_ASSERT(ArmOnlySafe_A, arm_accepted || now_accepted |-> safe_q[written_next_mode])
  `SW_ASSERT(ArmedEntrySafe_A, armed_q |-> safe_q[next_mode_q])
  `SW_ASSERT(InFlightOnlyArmed_A, in_flight_q |-> armed_q)
  `SW_ASSERT(ReleaseOnlySafe_A, dp_reset_q && !dp_reset_d |-> safe_q[active_q])
  `SW_ASSERT(RefusalAnswersError_A, cfg_refused |-> pslverr_o)

  `SW_ASSERT(WaitOnlyInAccess_A,
             out_of_reset_q && !ready |-> psel_i && penable_i && (!captured_q || is_qmon))
  `SW_ASSERT(MonitorAnswerNextClock_A, qmon_req_o.access |=> ready)
  `SW_ASSERT(ErrorOnlyInAccess_A, pslverr_o |-> complete)
  `SW_ASSERT(ErrorReadsZero_A, pslverr_o |-> prdata_o == '0)
  `SW_ASSERT(NoArmInSoftReset_A, !(armed_q && dp_reset_q))
  `SW_ASSERT(LoadsExclusive_A, !(mode_ctrl_o.load_active && mode_ctrl_o.switch_now))
  `SW_ASSERT(SwitchNowIsPulse_A, mode_ctrl_o.switch_now |=> !mode_ctrl_o.switch_now)
  `SW_ASSERT(NextModeFrozenWhileArmed_A, armed_q |=> $stable(next_mode_q))
  `SW_ASSERT(PendingEntryFrozenWhileArmed_A, armed_q |=> $stable(pending_entry))
  `SW_ASSERT(ActiveOnlyOnSwitch_A, !switch_completed && !apply_next_q |=> $stable(active_q))
  `SW_ASSERT(AbortSetsStatus_A, switch_aborted |=> irq_status_q[IRQ_SWITCH_ABORTED])
  `SW_ASSERT(SetWinsOverClear_A, irq_set[IRQ_FIFO_OVERFLOW] |=> irq_status_q[IRQ_FIFO_OVERFLOW])
  `SW_ASSERT_KNOWN(ApbKnown_A, {pready_o, pslverr_o, prdata_o})
  `SW_ASSERT_KNOWN(ModeCtrlKnown_A, mode_ctrl_o)
  `SW_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `SW_ASSERT(ForwardOnlyInRange_A, qmon_req_o.access |-> is_qmon && access && captured_q)
  `SW_ASSERT(TapAndLevelReadOnly_A,
             complete && pwrite_i && (is_eq_tap || is_vit_level) && is_global |-> pslverr_o)

endmodule
