// Trellis tables, widths and internal types of the Viterbi detector

package sw_vit_pkg;

  import sw_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Trellis
  localparam int STATES = 6;
  localparam int STATE_W = 3;
  localparam int BRANCHES = VIT_LEVELS;
  localparam int BRANCH_W = 4;
  localparam int STEPS = LANES;
  localparam int NO_BRANCH = BRANCHES;

  // Branch metric, from an error of ERROR_W (sw_pkg) bits, which holds a sample minus a level
  localparam int MAG_W = 10;
  localparam int MAG_MAX = 511;
  localparam int BM_SHIFT = 6;
  localparam int BM_W = 12;
  localparam int BM_MAX = (MAG_MAX * MAG_MAX) >> BM_SHIFT;

  // Path metrics. Metrics more than five steps apart are joined by a path of exactly five
  // steps, so the spread stays within SPREAD_STEPS metrics and two candidates of one state
  // within SPREAD_STEPS + STEPS of them.
  localparam int SPREAD_STEPS = 5;
  localparam int PM_W = 17;

  // Survivor memory
  localparam int SURV_WORDS = 12;

  // Level adaptation
  localparam int LEVEL_MIN = -(1 << (VIT_LEVEL_W - 1));
  localparam int LEVEL_MAX = (1 << (VIT_LEVEL_W - 1)) - 1;
  localparam int ERRSUM_W = 13;
  localparam int ACC_W = 13;
  localparam int THRESHOLD_SHIFT = 4;
  localparam int THRESHOLD_W = 8;

  // Word-gated delays
  localparam int META_WORDS = 15;
  localparam int SAMPLE_LINE_WORDS = 15;

  localparam int MARGIN_MAX = (1 << VIT_MARGIN_W) - 1;

  typedef logic signed [VIT_LEVEL_W-1:0] level_t;
  typedef level_t [BRANCHES-1:0] level_table_t;
  typedef logic [STATE_W-1:0] state_bits_t;
  typedef logic [BRANCH_W-1:0] pattern_t;

  // Index, defect flags and tag of a word on its way to the read-out
  typedef struct packed {
    bit_index_t  index;
    lane_mask_t  defect;
    switch_tag_t tag;
  } vit_meta_t;

  // State bits, oldest bit in bit 2
  function automatic state_bits_t state_bits(int state);
    case (state)
      0: return 3'b000;
      1: return 3'b001;
      2: return 3'b011;
      3: return 3'b111;
      4: return 3'b110;
      default: return 3'b100;
    endcase
  endfunction

  // Branch of a four-bit pattern (oldest bit in bit 3), NO_BRANCH for a run of one
  function automatic int branch_of(pattern_t pattern);
    case (pattern)
      4'b0000: return 0;
      4'b0001: return 1;
      4'b0011: return 2;
      4'b0111: return 3;
      4'b1111: return 4;
      4'b1110: return 5;
      4'b1100: return 6;
      4'b1000: return 7;
      4'b1001: return 8;
      4'b0110: return 9;
      default: return NO_BRANCH;
    endcase
  endfunction

  // Branch of step t of the four-step path from state i to state j through free bit c
  function automatic int path_branch(int source, int to, logic free_bit, int step);
    logic [6:0] path;
    path = {state_bits(source), free_bit, state_bits(to)};
    return branch_of(path[6-step-:BRANCH_W]);
  endfunction

  // The path exists when each of its four steps is a branch
  function automatic bit path_exists(int source, int to, logic free_bit);
    for (int step = 0; step < STEPS; step++) begin
      if (path_branch(source, to, free_bit, step) == NO_BRANCH) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int path_count(int source, int to);
    return int'(path_exists(source, to, 1'b0)) + int'(path_exists(source, to, 1'b1));
  endfunction

  // Pattern of each branch, oldest bit in bit 3
  function automatic pattern_t branch_pattern(int branch);
    case (branch)
      0: return 4'b0000;
      1: return 4'b0001;
      2: return 4'b0011;
      3: return 4'b0111;
      4: return 4'b1111;
      5: return 4'b1110;
      6: return 4'b1100;
      7: return 4'b1000;
      8: return 4'b1001;
      default: return 4'b0110;
    endcase
  endfunction

  function automatic int polar(logic bit_value, logic [LEVEL_W-1:0] weight);
    return bit_value ? int'(weight) : -int'(weight);
  endfunction

  // Initial level of each branch for a target, clamped to the level range
  function automatic level_table_t initial_levels(target_e target, logic [LEVEL_W-1:0] level_a,
                                                  logic [LEVEL_W-1:0] level_b);
    level_table_t levels;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      pattern_t pattern = branch_pattern(branch);
      int sum;
      if (target == TARGET_ABBA) begin
        sum = polar(pattern[3], level_a) + polar(pattern[2], level_b) + polar(pattern[1], level_b) +
            polar(pattern[0], level_a);
      end else begin
        sum = polar(pattern[2], level_a) + polar(pattern[1], level_b) + polar(pattern[0], level_a);
      end
      if (sum > LEVEL_MAX) sum = LEVEL_MAX;
      if (sum < LEVEL_MIN) sum = LEVEL_MIN;
      levels[branch] = level_t'(sum);
    end
    return levels;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
