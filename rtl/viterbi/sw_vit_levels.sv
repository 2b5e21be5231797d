// Level table and level adaptation of the Viterbi detector.
// Each sample waits in a word-gated line until its decided bits arrive. Its decided
// branch then adds the sample's error to that branch's accumulator, and a sum at or past
// the threshold moves the level one LSB and clears the accumulator. A load writes the
// initial levels, a re-init writes the levels of the last load again, and either drops
// every sample that arrived before it.

`include "sw_assert.svh"

module sw_vit_levels
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              soft_rst_i,
    input  logic                              advance_i,
    input  logic                              reload_i,
    input  level_table_t                      reload_levels_i,
    input  logic            [THRESHOLD_W-1:0] reload_threshold_i,
    input  logic                              reinit_i,
    input  logic                              freeze_i,
    input  sample_t         [      STEPS-1:0] sample_i,
    input  logic            [      STEPS-1:0] sample_ok_i,
    input  logic                              decided_valid_i,
    input  lane_mask_t                        decided_i,
    input  bit_index_t                        decided_index_i,
    output level_table_t                      levels_o,
    output level_table_t                      home_o,
    output detector_error_t                   error_o
);

  typedef logic signed [ERRSUM_W-1:0] errsum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  localparam int SUM_W = ACC_W + 1;

  // Sample line
  sample_t [SAMPLE_LINE_WORDS-1:0][STEPS-1:0] line_sample_q;
  logic [SAMPLE_LINE_WORDS-1:0][STEPS-1:0] line_ok_q;

  // Decided words
  logic decided_valid_q;
  logic decided_prev_valid_q;
  lane_mask_t decided_q;
  lane_mask_t decided_prev_q;
  bit_index_t decided_index_q;

  // Error sums
  logic [BRANCHES-1:0] hit_q;
  logic [BRANCHES-1:0] hit_d;
  errsum_t [BRANCHES-1:0] errsum_q;
  errsum_t [BRANCHES-1:0] errsum_d;
  detector_error_t error_q;
  detector_error_t error_d;
  logic [STEPS-1:0] step_used;
  logic signed [STEPS-1:0][ERROR_W-1:0] step_error;

  // Table
  logic restart;
  level_table_t home_q;
  logic [THRESHOLD_W-1:0] threshold_q;
  level_table_t level_q;
  level_table_t level_d;
  acc_t [BRANCHES-1:0] acc_q;
  acc_t [BRANCHES-1:0] acc_d;

  assign restart = reload_i || reinit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_ok_q <= '0;
    end else if (soft_rst_i) begin
      line_ok_q <= '0;
    end else if (restart) begin
      line_ok_q <= '0;
      if (advance_i) line_ok_q[0] <= sample_ok_i;
    end else if (advance_i) begin
      line_ok_q <= {line_ok_q[SAMPLE_LINE_WORDS-2:0], sample_ok_i};
    end
  end

  // Samples are read only with their ok flag
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      line_sample_q <= {line_sample_q[SAMPLE_LINE_WORDS-2:0], sample_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_valid_q <= 1'b0;
      decided_prev_valid_q <= 1'b0;
    end else if (soft_rst_i) begin
      decided_valid_q <= 1'b0;
      decided_prev_valid_q <= 1'b0;
    end else if (advance_i && decided_valid_i) begin
      decided_valid_q <= 1'b1;
      decided_prev_valid_q <= decided_valid_q;
    end
  end

  // Decided bits are read only with their valid
  always_ff @(posedge clk_i) begin
    if (advance_i && decided_valid_i) begin
      decided_q <= decided_i;
      decided_prev_q <= decided_q;
      decided_index_q <= decided_index_i;
    end
  end

  // Decided branch of each step and the error sum of each branch
  always_comb begin
    logic [2*LANES-1:0] in_time;
    logic [STEPS-1:0][BRANCHES-1:0] step_hit;
    in_time = {decided_q, decided_prev_q};
    for (int step = 0; step < STEPS; step++) begin
      pattern_t pattern;
      int branch;
      pattern = {in_time[step+1], in_time[step+2], in_time[step+3], in_time[step+4]};
      branch  = branch_of(pattern);
      for (int index = 0; index < BRANCHES; index++) begin
        step_hit[step][index] = decided_prev_valid_q && line_ok_q[SAMPLE_LINE_WORDS-1][step] &&
            (branch == index);
      end
      step_used[step]  = |step_hit[step];
      step_error[step] = '0;
      if (branch != NO_BRANCH) begin
        step_error[step] = ERROR_W'(line_sample_q[SAMPLE_LINE_WORDS-1][step]) -
            ERROR_W'(level_q[branch]);
      end
    end
    for (int index = 0; index < BRANCHES; index++) begin
      errsum_d[index] = '0;
      hit_d[index] = 1'b0;
      for (int step = 0; step < STEPS; step++) begin
        if (step_hit[step][index]) begin
          errsum_d[index] = errsum_d[index] + ERRSUM_W'(line_sample_q[SAMPLE_LINE_WORDS-1][step]) -
              ERRSUM_W'(level_q[index]);
          hit_d[index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else if (soft_rst_i) begin
      hit_q <= '0;
    end else if (restart) begin
      hit_q <= '0;
    end else if (advance_i) begin
      hit_q <= hit_d;
    end
  end

  // Branch error of the decided word, for the lock-quality check. The register is written
  // whole in every clock. With field writes to it the Verilator top-level model decided
  // wrong bits far from this unit (top_bd4_clean), so keep it that way.
  always_comb begin
    logic signed [STEPS-1:0][ERROR_W-1:0] used_error;
    for (int step = 0; step < STEPS; step++) begin
      used_error[step] = step_used[step] ? step_error[step] : '0;
    end
    error_d = '{
        valid: decided_valid_q,
        index: decided_index_q,
        error: used_error,
        used: step_used
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (soft_rst_i || !advance_i) begin
      error_q <= '0;
    end else begin
      error_q <= error_d;
    end
  end

  // Error sums are read only with their hit flag
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      errsum_q <= errsum_d;
    end
  end

  // Accumulate and step
  always_comb begin
    logic [ACC_W-1:0] limit;
    limit   = ACC_W'(threshold_q) << THRESHOLD_SHIFT;
    level_d = level_q;
    acc_d   = acc_q;
    for (int index = 0; index < BRANCHES; index++) begin
      logic signed [SUM_W-1:0] sum;
      sum = SUM_W'(acc_q[index]) + SUM_W'(errsum_q[index]);
      if (hit_q[index] && !freeze_i && threshold_q != '0) begin
        if (sum >= $signed({1'b0, limit})) begin
          acc_d[index] = '0;
          if (level_q[index] != level_t'(LEVEL_MAX)) level_d[index] = level_q[index] + 1'b1;
        end else if (sum <= -$signed({1'b0, limit})) begin
          acc_d[index] = '0;
          if (level_q[index] != level_t'(LEVEL_MIN)) level_d[index] = level_q[index] - 1'b1;
        end else begin
          acc_d[index] = ACC_W'(sum);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= '0;
      home_q <= '0;
      level_q <= '0;
      acc_q <= '0;
    end else if (soft_rst_i) begin
      threshold_q <= '0;
      home_q <= '0;
      level_q <= '0;
      acc_q <= '0;
    end else if (reload_i) begin
      threshold_q <= reload_threshold_i;
      home_q <= reload_levels_i;
      level_q <= reload_levels_i;
      acc_q <= '0;
    end else if (reinit_i) begin
      level_q <= home_q;
      acc_q   <= '0;
    end else if (advance_i) begin
      level_q <= level_d;
      acc_q   <= acc_d;
    end
  end

  assign levels_o = level_q;
  assign home_o   = home_q;
  assign error_o  = error_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  logic reinit_only;
  logic [ACC_W-1:0] limit_now;
  assign reinit_only = reinit_i && !reload_i && !soft_rst_i;
  assign limit_now   = ACC_W'(threshold_q) << THRESHOLD_SHIFT;

  for (genvar index = 0; index < BRANCHES; index++) begin : g_branch_check
    `SW_ASSERT(acc_inside_threshold, (threshold_q == '0) ? (acc_q[index] == '0) : ($signed(
               {acc_q[index][ACC_W-1], acc_q[index]}) < $signed({1'b0, limit_now}) && $signed(
               {acc_q[index][ACC_W-1], acc_q[index]}) > -$signed({1'b0, limit_now})))
    `SW_ASSERT(level_moves_one_lsb,
               $past(
                   advance_i && !reload_i && !reinit_i && !soft_rst_i
               ) |-> (int'(level_q[index]) - int'($past(
                   level_q[index]
               )) <= 1 && int'($past(
                   level_q[index]
               )) - int'(level_q[index]) <= 1))
    `SW_ASSERT(frozen_level_holds,
               $past(
                   advance_i && freeze_i && !reload_i && !reinit_i && !soft_rst_i
               ) |-> level_q[index] == $past(
                   level_q[index]
               ) && acc_q[index] == $past(
                   acc_q[index]
               ))
  end
`endif
  `SW_ASSERT_KNOWN(levels_known, levels_o)
  `SW_ASSERT_KNOWN(error_valid_known, error_o.valid)
  `SW_ASSERT(reinit_restores_home, reinit_only |=> levels_o == $past(home_q) && acc_q == '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
