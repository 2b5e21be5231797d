// Defect state, guards and erasure marks.
// Runs of defective words become defects with start and stop pulses, and a post-guard
// count keeps the freeze and the marks up after each one. The marks of every word enter a
// word-gated line of flags that meets the same word at the framer input, and the
// pre-guard is ORed into the words still in the line when a defect starts.

`include "sw_assert.svh"

module sw_defect_mark
  import sw_pkg::*;
  import sw_defect_pkg::*;
#(
    // Only the erasure proof runs a shorter line
    parameter int LINE_WORDS  = MARK_WORDS,
    parameter int LINE_CLOCKS = MARK_CLOCKS
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          soft_rst_i,
    input  defect_cond_t  cond_i,
    input  detect_word_t  detect_i,
    output defect_state_t defect_o,
    output detect_word_t  detect_o,
    output logic          defect_mark_o
);

  localparam int LAST_SLOT = LINE_WORDS - 1;
  localparam int LAST_STAGE = LINE_CLOCKS - 1;

  // Defect state
  logic active_q;
  logic active_d;
  logic freeze_q;
  logic freeze_d;
  logic start_q;
  logic start_d;
  logic stop_q;
  logic stop_d;
  bit_index_t first_q;
  bit_index_t first_d;
  bit_index_t last_q;
  bit_index_t last_d;
  post_guard_t remain_q;
  post_guard_t remain_d;
  lane_mask_t word_marks;

  // Mark line
  logic [LINE_WORDS-1:0] slot_valid_q;
  lane_mask_t [LINE_WORDS-1:0] slot_marks_q;
  lane_mask_t [LINE_WORDS-1:0] pre_marks;
  logic [LINE_CLOCKS-1:0] stage_valid_q;
  lane_mask_t [LINE_CLOCKS-1:0] stage_marks_q;
  lane_mask_t line_marks;

  detect_word_t detect_d;
  detect_word_t detect_q;
  logic defect_mark_q;

  // Defects and post-guard
  always_comb begin
    post_guard_t guard;
    active_d = active_q;
    freeze_d = freeze_q;
    first_d = first_q;
    last_d = last_q;
    remain_d = remain_q;
    start_d = 1'b0;
    stop_d = 1'b0;
    word_marks = '0;
    guard = remain_q;
    if (cond_i.valid) begin
      if (cond_i.defective) begin
        word_marks = '1;
        if (!active_q) begin
          start_d  = 1'b1;
          active_d = 1'b1;
          first_d  = cond_i.index;
        end
      end else begin
        // The guard still owed to an earlier defect can outlast this one's, for example
        // after a mode switch lowered G, so a stop keeps the larger count
        if (active_q) begin
          if (cond_i.post_guard > remain_q) guard = cond_i.post_guard;
          stop_d = 1'b1;
          active_d = 1'b0;
          last_d = cond_i.index - 1'b1;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          word_marks[lane] = guard > POST_GUARD_W'(lane);
        end
      end
      remain_d = (guard > POST_GUARD_W'(LANES)) ? guard - POST_GUARD_W'(LANES) : '0;
      freeze_d = word_marks != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      freeze_q <= 1'b0;
      start_q  <= 1'b0;
      stop_q   <= 1'b0;
      first_q  <= '0;
      last_q   <= '0;
      remain_q <= '0;
    end else if (soft_rst_i) begin
      active_q <= 1'b0;
      freeze_q <= 1'b0;
      start_q  <= 1'b0;
      stop_q   <= 1'b0;
      first_q  <= '0;
      last_q   <= '0;
      remain_q <= '0;
    end else begin
      active_q <= active_d;
      freeze_q <= freeze_d;
      start_q  <= start_d;
      stop_q   <= stop_d;
      first_q  <= first_d;
      last_q   <= last_d;
      remain_q <= remain_d;
    end
  end

  always_comb begin
    defect_o.freeze = freeze_q;
    defect_o.active = active_q;
    defect_o.start  = start_q;
    defect_o.stop   = stop_q;
    defect_o.first  = first_q;
    defect_o.last   = last_q;
  end

  // Pre-guard. Slot s holds the word 4 * (s + 1) bits before the starting one.
  always_comb begin
    for (int slot = 0; slot < LINE_WORDS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pre_marks[slot][lane] = start_d &&
            (PRE_GUARD_W'(LANES * (slot + 1) - lane) <= cond_i.pre_guard);
      end
    end
  end

  // Mark line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_marks_q <= '0;
    end else if (soft_rst_i) begin
      slot_valid_q <= '0;
      slot_marks_q <= '0;
    end else if (cond_i.valid) begin
      slot_valid_q <= {slot_valid_q[LAST_SLOT-1:0], 1'b1};
      slot_marks_q[0] <= word_marks;
      for (int slot = 1; slot < LINE_WORDS; slot++) begin
        slot_marks_q[slot] <= slot_marks_q[slot-1] | pre_marks[slot-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_marks_q <= '0;
    end else if (soft_rst_i) begin
      stage_valid_q <= '0;
      stage_marks_q <= '0;
    end else begin
      stage_valid_q[0] <= cond_i.valid && slot_valid_q[LAST_SLOT];
      stage_marks_q[0] <= slot_marks_q[LAST_SLOT] | pre_marks[LAST_SLOT];
      for (int stage = 1; stage < LINE_CLOCKS; stage++) begin
        stage_valid_q[stage] <= stage_valid_q[stage-1];
        stage_marks_q[stage] <= stage_marks_q[stage-1];
      end
    end
  end

  assign line_marks = stage_valid_q[LAST_STAGE] ? stage_marks_q[LAST_STAGE] : '0;

  // Marking stage
  always_comb begin
    detect_d = detect_i;
    detect_d.erase = detect_i.erase | line_marks;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_q <= '0;
      defect_mark_q <= 1'b0;
    end else if (soft_rst_i) begin
      detect_q <= '0;
      defect_mark_q <= 1'b0;
    end else begin
      detect_q <= detect_d;
      defect_mark_q <= detect_i.valid && line_marks != '0;
    end
  end

  assign detect_o = detect_q;
  assign defect_mark_o = defect_mark_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(active_freezes, !defect_o.active || defect_o.freeze)
  `SW_ASSERT(start_stop_apart, !(defect_o.start && defect_o.stop))
  `SW_ASSERT(start_sets_active, !defect_o.start || defect_o.active)
  `SW_ASSERT(stop_clears_active, !defect_o.stop || !defect_o.active)
  `SW_ASSERT(erasures_kept, !$past(detect_i.valid && !soft_rst_i) || ((detect_o.erase & $past
             (detect_i.erase)) == $past(detect_i.erase)))
  `SW_ASSERT_KNOWN(detect_valid_known, detect_o.valid)
  `SW_ASSERT_KNOWN(freeze_known, defect_o.freeze)

`ifndef SYNTHESIS
  // Index line beside the marks, so a latency mismatch of the two paths shows at once
  bit_index_t [ LINE_WORDS-1:0] slot_index_q;
  bit_index_t [LINE_CLOCKS-1:0] stage_index_q;

  always_ff @(posedge clk_i) begin
    if (cond_i.valid) begin
      slot_index_q <= {slot_index_q[LAST_SLOT-1:0], cond_i.index};
    end
    stage_index_q <= {stage_index_q[LAST_STAGE-1:0], slot_index_q[LAST_SLOT]};
  end

  // Clean words since the last defective one, and the guard that defect's stop owes: its
  // own G or what is left of the previous stop's guard, for the freeze check that the
  // proof defect_freeze also makes
  localparam int CLEAN_W = POST_GUARD_W + 1;
  logic seen_q;
  logic [CLEAN_W-1:0] clean_q;
  logic [CLEAN_W-1:0] since_stop_q;
  post_guard_t guard_q;
  logic [CLEAN_W+1:0] guard_spent;
  logic [CLEAN_W+1:0] guard_left;

  assign guard_spent = {since_stop_q, 2'b00};
  assign guard_left = ((CLEAN_W + 2)'(guard_q) > guard_spent) ?
      (CLEAN_W + 2)'(guard_q) - guard_spent : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      clean_q <= '0;
      since_stop_q <= '1;
      guard_q <= '0;
    end else if (soft_rst_i) begin
      seen_q <= 1'b0;
      clean_q <= '0;
      since_stop_q <= '1;
      guard_q <= '0;
    end else if (cond_i.valid) begin
      if (since_stop_q != '1) since_stop_q <= since_stop_q + 1'b1;
      if (cond_i.defective) begin
        seen_q  <= 1'b1;
        clean_q <= '0;
      end else begin
        if (active_q) begin
          since_stop_q <= CLEAN_W'(1);
          guard_q <= (guard_left > (CLEAN_W + 2)'(cond_i.post_guard)) ?
              POST_GUARD_W'(guard_left) : cond_i.post_guard;
        end
        if (clean_q != '1) clean_q <= clean_q + 1'b1;
      end
    end
  end

  `SW_ASSERT(
      freeze_follows_guard,
      defect_o.freeze == (seen_q && (clean_q == '0 || (CLEAN_W + 2)'(clean_q - 1'b1) * 4 < (CLEAN_W + 2)'(guard_q))))

  `SW_ASSERT(line_meets_detect,
             stage_valid_q[LAST_STAGE] == (detect_i.valid && !soft_rst_i) || soft_rst_i)
  `SW_ASSERT(
      line_index_matches,
      !(stage_valid_q[LAST_STAGE] && detect_i.valid) || stage_index_q[LAST_STAGE] == detect_i.index)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
