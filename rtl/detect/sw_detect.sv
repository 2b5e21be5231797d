// Threshold detector, RLL corrector and word-gated delay line.
// Bits are sliced on samples or mid-points by target, repaired by RLL rules A and B, and
// sent undelayed to the timing loop, each with the zero-crossing value ahead of it. The
// framer copy carries erasures and goes through a delay line so that it arrives
// VIT_PATH_WORDS words plus VIT_PATH_CLOCKS clocks after the bit word came in, in step with
// the Viterbi path.

`include "sw_assert.svh"

module sw_detect
  import sw_pkg::*;
  import sw_detect_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the detector fields and load strobes are used
    input  mode_ctrl_t           mode_ctrl_i,
    input  mode_cfg_t            cfg_active_i,
    input  mode_cfg_t            cfg_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bit_word_t            bit_word_i,
    input  lock_state_e          lock_state_i,
    output decision_word_t       decision_o,
    output detect_word_t         detect_o,
    output logic           [2:0] rll_corrections_o
);

  localparam int DECISION_WORDS = 2;
  localparam int DECISION_CLOCKS = 2;
  localparam int DETECT_W = $bits(detect_word_t) - 1;

  logic in_valid;
  detect_mode_t working_q;
  detect_mode_t active_mode;
  detect_mode_t pending_mode;
  logic first_q;
  bit_mode_t [LANES-1:0] lane_mode;
  sliced_word_t sliced;
  decision_word_t decision;
  target_e crossing_target_q;
  target_e crossing_target;
  detect_word_t framer_word;
  logic [DETECT_W-1:0] delayed_data;
  logic delayed_valid;

  assign in_valid = bit_word_i.valid && !soft_rst_i;

  // Working copy
  always_comb begin
    active_mode.target = cfg_active_i.detect.target;
    active_mode.rll = cfg_active_i.detect.rll;
    active_mode.rll_enable = cfg_active_i.detect.rll_enable;
    pending_mode.target = cfg_pending_i.detect.target;
    pending_mode.rll = cfg_pending_i.detect.rll;
    pending_mode.rll_enable = cfg_pending_i.detect.rll_enable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      working_q <= '0;
    end else if (soft_rst_i) begin
      working_q <= '0;
    end else if (mode_ctrl_i.load_active) begin
      working_q <= active_mode;
    end else if (mode_ctrl_i.switch_now) begin
      working_q <= pending_mode;
    end else if (in_valid && bit_word_i.tag.active) begin
      working_q <= pending_mode;
    end
  end

  // The first bit after a reset and bit B start the corrector afresh
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (soft_rst_i) begin
      first_q <= 1'b1;
    end else if (in_valid) begin
      first_q <= 1'b0;
    end
  end

  // Mode of each arriving bit
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic
      logic
      after_switch = bit_word_i.tag.active && (LANE_W'(lane) >= bit_word_i.tag.lane);
      automatic detect_mode_t mode = after_switch ? pending_mode : working_q;
      lane_mode[lane].target = mode.target;
      lane_mode[lane].rll = mode.rll;
      lane_mode[lane].rll_enable = mode.rll_enable;
      lane_mode[lane].fresh = (bit_word_i.tag.active && LANE_W'(lane) == bit_word_i.tag.lane) ||
          (lane == 0 && first_q);
    end
  end

  // Slicer and rule A
  sw_detect_slicer u_slicer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .in_valid_i(in_valid),
      .bit_word_i(bit_word_i),
      .mode_i    (lane_mode),
      .sliced_o  (sliced)
  );

  // Rule B
  sw_detect_runs u_runs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .sliced_i     (sliced),
      .decision_o   (decision),
      .corrections_o(rll_corrections_o)
  );

  // Crossing target of the word on decision_o. It follows loads in the clock of the word,
  // as the consumers' working copies do, so it can differ from the targets the bits were
  // sliced with in a tagged word and in the words in flight at a command switch.
  always_comb begin
    crossing_target = crossing_target_q;
    if (mode_ctrl_i.load_active) begin
      crossing_target = active_mode.target;
    end else if (mode_ctrl_i.switch_now || (decision.valid && decision.tag.active)) begin
      crossing_target = pending_mode.target;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_target_q <= TARGET_ABA;
    end else if (soft_rst_i) begin
      crossing_target_q <= TARGET_ABA;
    end else begin
      crossing_target_q <= crossing_target;
    end
  end

  // Zero crossings, the sample of each bit on PR(a,b,b,a)
  always_comb begin
    decision_o = decision;
    if (crossing_target == TARGET_ABBA) decision_o.crossing = decision.sample;
  end

  // Framer word, erased outside TRACK
  always_comb begin
    framer_word.valid = decision.valid;
    framer_word.index = decision.index;
    framer_word.bits  = decision.bits;
    framer_word.erase = decision.defect | {LANES{lock_state_i != LOCK_TRACK}};
    framer_word.tag   = decision.tag;
  end

  // Delay to the Viterbi path latency
  sw_word_delay #(
      .WORDS (VIT_PATH_WORDS - DECISION_WORDS),
      .CLOCKS(VIT_PATH_CLOCKS - DECISION_CLOCKS),
      .WIDTH (DETECT_W)
  ) u_delay (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (framer_word.valid),
      .in_data_i  (framer_word[DETECT_W-1:0]),
      .out_valid_o(delayed_valid),
      .out_data_o (delayed_data)
  );

  assign detect_o = {delayed_valid, delayed_data};

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(decision_valid_known, decision_o.valid)
  `SW_ASSERT_KNOWN(detect_valid_known, detect_o.valid)
  `SW_ASSERT(corrections_match_mask, rll_corrections_o == 3'($countones
             (decision_o.corrected & {LANES{decision_o.valid}})))

`ifndef SYNTHESIS
  // Words arrived in a row with correction off in every lane, saturating at 3
  logic [1:0] disabled_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disabled_words_q <= '0;
    end else if (soft_rst_i) begin
      disabled_words_q <= '0;
    end else if (in_valid) begin
      if ((lane_mode[0].rll_enable | lane_mode[1].rll_enable | lane_mode[2].rll_enable |
           lane_mode[3].rll_enable) != 1'b0) begin
        disabled_words_q <= '0;
      end else if (disabled_words_q != 2'd3) begin
        disabled_words_q <= disabled_words_q + 1'b1;
      end
    end
  end

  // A word whose neighbours all had correction off leaves with its raw bits
  `SW_ASSERT(disabled_passes_raw, decision_o.valid && $past(disabled_words_q, DECISION_CLOCKS)
                                  == 2'd3 |-> decision_o.bits == decision_o.raw)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
