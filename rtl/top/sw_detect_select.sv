// Per-lane choice between the Viterbi and the threshold decisions at the framer input

`include "sw_assert.svh"

module sw_detect_select
  import sw_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         soft_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the detector fields and load strobes are used
    input  mode_ctrl_t   mode_ctrl_i,
    input  mode_cfg_t    cfg_active_i,
    input  mode_cfg_t    cfg_pending_i,
    input  detect_word_t viterbi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  detect_word_t threshold_i,
    output detect_word_t detect_o,
    output lane_mask_t   disagree_o
);

  detector_e working_q;

  // Working copy: load_active over switch_now over the tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      working_q <= DET_THRESHOLD;
    end else if (soft_rst_i) begin
      working_q <= DET_THRESHOLD;
    end else if (mode_ctrl_i.load_active) begin
      working_q <= cfg_active_i.detect.detector;
    end else if (mode_ctrl_i.switch_now) begin
      working_q <= cfg_pending_i.detect.detector;
    end else if (threshold_i.valid && threshold_i.tag.active) begin
      working_q <= cfg_pending_i.detect.detector;
    end
  end

  // Lanes from bit B on take the pending entry's detector
  always_comb begin
    detect_o = threshold_i;
    for (int lane = 0; lane < LANES; lane++) begin
      automatic
      logic
      after_switch = threshold_i.tag.active && (LANE_W'(lane) >= threshold_i.tag.lane);
      automatic detector_e detector = after_switch ? cfg_pending_i.detect.detector : working_q;
      if (detector == DET_VITERBI) detect_o.bits[lane] = viterbi_i.bits[lane];
    end
  end

  assign disagree_o = (threshold_i.bits ^ viterbi_i.bits) & {LANES{threshold_i.valid}};

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(detectors_in_step, viterbi_i.valid == threshold_i.valid)
  `SW_ASSERT(same_word, threshold_i.valid |-> viterbi_i.index == threshold_i.index)
  `SW_ASSERT_KNOWN(detect_valid_known, detect_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
