// Branch errors and single-step branch metrics of the Viterbi detector

`include "sw_assert.svh"

module sw_vit_branch
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           soft_rst_i,
    input  logic                                           advance_i,
    input  sample_t      [STEPS-1:0]                       sample_i,
    input  logic         [STEPS-1:0]                       use_initial_i,
    input  level_table_t                                   levels_i,
    input  level_table_t                                   initial_levels_i,
    output logic                                           valid_o,
    output logic         [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] metric_o
);

  logic mag_valid_q;
  logic [STEPS-1:0][BRANCHES-1:0][MAG_W-1:0] mag_q;
  logic [STEPS-1:0][BRANCHES-1:0][MAG_W-1:0] mag_d;
  logic metric_valid_q;
  logic [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] metric_q;
  logic [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] metric_d;

  // Clamped error magnitudes
  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        logic signed [ERROR_W-1:0] error;
        logic [ERROR_W-1:0] magnitude;
        level_t level;
        level = use_initial_i[step] ? initial_levels_i[branch] : levels_i[branch];
        error = ERROR_W'(sample_i[step]) - ERROR_W'(level);
        magnitude = error[ERROR_W-1] ? ERROR_W'(-error) : ERROR_W'(error);
        mag_d[step][branch] = (magnitude > ERROR_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : MAG_W'(magnitude);
      end
    end
  end

  // Squared magnitudes, truncated to BM_W bits
  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        // The low BM_SHIFT bits of the square are dropped by design
        /* verilator lint_off UNUSEDSIGNAL */
        logic [2*MAG_W-1:0] square;
        /* verilator lint_on UNUSEDSIGNAL */
        square = mag_q[step][branch] * mag_q[step][branch];
        metric_d[step][branch] = square[BM_SHIFT+:BM_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
      metric_valid_q <= 1'b0;
    end else if (soft_rst_i) begin
      mag_valid_q <= 1'b0;
      metric_valid_q <= 1'b0;
    end else if (advance_i) begin
      mag_valid_q <= 1'b1;
      metric_valid_q <= mag_valid_q;
    end
  end

  // Data stages need no reset because each stage carries its own valid
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      mag_q <= mag_d;
      metric_q <= metric_d;
    end
  end

  assign valid_o  = metric_valid_q;
  assign metric_o = metric_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(valid_known, valid_o)
  `SW_ASSERT(metric_valid_needs_mag, metric_valid_q |-> mag_valid_q)
`ifndef SYNTHESIS
  for (genvar step = 0; step < STEPS; step++) begin : g_step_check
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch_check
      `SW_ASSERT(metric_bounded, valid_o |-> metric_o[step][branch] <= BM_W'(BM_MAX))
    end
  end
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
