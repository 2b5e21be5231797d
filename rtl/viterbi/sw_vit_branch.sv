// Branch errors and single-step branch metrics of the Viterbi detector

`include "sw_assert.svh"

module sw_vit_branch
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             soft_rst_i,
    input  logic                                             advance_i,
    input  sample_t      [STEPS-1:0]                         sample_i,
    input  logic         [STEPS-1:0]                         use_initial_i,
    input  logic         [STEPS-1:0]                         use_home_i,
    input  level_table_t                                     levels_i,
    input  level_table_t                                     initial_levels_i,
    input  level_table_t                                     home_levels_i,
    output logic                                             valid_o,
    output logic         [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] metric_o
);

  logic metric_valid_q;
  logic [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] metric_q;
  logic [STEPS-1:0][BRANCHES-1:0][BM_W-1:0] metric_d;

  // Squared error, or the clamp value when |e| passes MAG_MAX
  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        logic signed [ERROR_W-1:0] error;
        logic signed [MAG_W-1:0] error_short;
        logic outside;
        // The low BM_SHIFT bits of the square are dropped by design
        /* verilator lint_off UNUSEDSIGNAL */
        logic signed [2*MAG_W-1:0] square;
        /* verilator lint_on UNUSEDSIGNAL */
        level_t level;
        if (use_initial_i[step]) level = initial_levels_i[branch];
        else if (use_home_i[step]) level = home_levels_i[branch];
        else level = levels_i[branch];
        error = ERROR_W'(sample_i[step]) - ERROR_W'(level);
        error_short = error[MAG_W-1:0];
        outside = (error > ERROR_W'(MAG_MAX)) || (error < -ERROR_W'(MAG_MAX));
        square = error_short * error_short;
        metric_d[step][branch] = outside ? BM_W'(BM_MAX) : square[BM_SHIFT+:BM_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_valid_q <= 1'b0;
    end else if (soft_rst_i) begin
      metric_valid_q <= 1'b0;
    end else if (advance_i) begin
      metric_valid_q <= 1'b1;
    end
  end

  // Metrics need no reset because they carry their own valid
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      metric_q <= metric_d;
    end
  end

  assign valid_o  = metric_valid_q;
  assign metric_o = metric_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(valid_known, valid_o)
`ifndef SYNTHESIS
  for (genvar step = 0; step < STEPS; step++) begin : g_step_check
    for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch_check
      `SW_ASSERT(metric_bounded, valid_o |-> metric_o[step][branch] <= BM_W'(BM_MAX))
    end
  end
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
