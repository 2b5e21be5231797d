// Four-step metrics of the merged trellis, with parallel paths resolved

`include "sw_assert.svh"

module sw_vit_merge
  import sw_vit_pkg::*;
#(
    parameter int METRIC_W = BM_W,
    parameter int GAP_W    = sw_pkg::VIT_MARGIN_W,
    localparam int SUM_W   = METRIC_W + 2
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          soft_rst_i,
    input  logic                                          advance_i,
    input  logic                                          valid_i,
    input  logic [ STEPS-1:0][BRANCHES-1:0][METRIC_W-1:0] metric_i,
    output logic                                          valid_o,
    output logic [STATES-1:0][  STATES-1:0][   SUM_W-1:0] sum_o,
    output logic [STATES-1:0][  STATES-1:0]               free_bit_o,
    output logic [STATES-1:0][  STATES-1:0][   GAP_W-1:0] gap_o
);

  localparam int GAP_MAX = (1 << GAP_W) - 1;

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (soft_rst_i) begin
      valid_q <= 1'b0;
    end else if (advance_i) begin
      valid_q <= valid_i;
    end
  end

  assign valid_o = valid_q;

  // One register set per merged branch; pairs without a path stay constant
  for (genvar source = 0; source < STATES; source++) begin : g_from
    for (genvar to = 0; to < STATES; to++) begin : g_to
      localparam int PATHS = path_count(source, to);

      if (PATHS == 0) begin : g_none
        assign sum_o[source][to] = '0;
        assign free_bit_o[source][to] = 1'b0;
        assign gap_o[source][to] = '0;
      end else begin : g_merged
        logic [1:0][SUM_W-1:0] path_sum;
        logic [SUM_W-1:0] sum_d;
        logic [SUM_W-1:0] sum_q;

        // Path sums through each free bit
        for (genvar free_bit = 0; free_bit < 2; free_bit++) begin : g_path
          if (path_exists(source, to, free_bit)) begin : g_sum
            assign path_sum[free_bit] = SUM_W'(metric_i[0][path_branch(
                source, to, free_bit, 0
            )]) + SUM_W'(metric_i[1][path_branch(
                source, to, free_bit, 1
            )]) + SUM_W'(metric_i[2][path_branch(
                source, to, free_bit, 2
            )]) + SUM_W'(metric_i[3][path_branch(
                source, to, free_bit, 3
            )]);
          end else begin : g_no_sum
            assign path_sum[free_bit] = '0;
          end
        end

        // Smaller sum wins, a tie takes free bit 0
        if (PATHS == 2) begin : g_parallel
          logic [SUM_W:0] difference;
          logic [SUM_W-1:0] gap;
          logic free_bit_d;
          logic [GAP_W-1:0] gap_d;
          logic free_bit_q;
          logic [GAP_W-1:0] gap_q;

          assign difference = {1'b0, path_sum[1]} - {1'b0, path_sum[0]};
          assign free_bit_d = difference[SUM_W];
          assign sum_d = free_bit_d ? path_sum[1] : path_sum[0];
          assign gap = free_bit_d ? SUM_W'(-difference) : difference[SUM_W-1:0];
          assign gap_d = (gap > SUM_W'(GAP_MAX)) ? GAP_W'(GAP_MAX) : GAP_W'(gap);

          always_ff @(posedge clk_i) begin
            if (advance_i) begin
              free_bit_q <= free_bit_d;
              gap_q <= gap_d;
            end
          end

          assign free_bit_o[source][to] = free_bit_q;
          assign gap_o[source][to] = gap_q;
        end else begin : g_single
          localparam logic FREE_BIT = !path_exists(source, to, 1'b0);
          assign sum_d = path_sum[FREE_BIT];
          assign free_bit_o[source][to] = FREE_BIT;
          assign gap_o[source][to] = GAP_W'(GAP_MAX);
        end

        always_ff @(posedge clk_i) begin
          if (advance_i) begin
            sum_q <= sum_d;
          end
        end

        assign sum_o[source][to] = sum_q;
      end
    end
  end

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(valid_known, valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
