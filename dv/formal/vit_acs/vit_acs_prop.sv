// Modulo path metrics stay within the spread bound, and every survivor stays legal

module vit_acs_prop
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input logic clk_i,
    input logic [STEPS-1:0][BRANCHES-1:0][1:0] metric_i
);

  // Small size: single-step metrics of 2 bits (BM_MAX 3), so the spread bound is 15 and
  // candidates of one state are at most 27 apart, inside the 6-bit modulus.
  localparam int METRIC_W = 2;
  localparam int SMALL_BM_MAX = (1 << METRIC_W) - 1;
  localparam int SUM_W = METRIC_W + 2;
  localparam int SMALL_PM_W = 6;
  localparam int GAP_W = 2;
  localparam int WORDS = 2;
  localparam int SMALL_SPREAD = SPREAD_STEPS * SMALL_BM_MAX;

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  logic merge_valid;
  logic [STATES-1:0][STATES-1:0][SUM_W-1:0] merged_sum;
  logic [STATES-1:0][STATES-1:0] merged_free_bit;
  logic [STATES-1:0][STATES-1:0][GAP_W-1:0] merged_gap;
  logic updated;
  logic [STATES-1:0][SMALL_PM_W-1:0] path_metric;
  logic [STATES-1:0][SMALL_PM_W-1:0] runner_metric;
  logic [STATES-1:0][GAP_W-1:0] winner_gap;
  lane_mask_t [STATES-1:0][WORDS-1:0] survivor;

  // A clock without an update leaves the metrics and survivors as they are, so an update
  // in every clock covers every order of words and bubbles.
  sw_vit_merge #(
      .METRIC_W(METRIC_W),
      .GAP_W   (GAP_W)
  ) u_merge (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(1'b0),
      .advance_i (1'b1),
      .valid_i   (1'b1),
      .metric_i  (metric_i),
      .valid_o   (merge_valid),
      .sum_o     (merged_sum),
      .free_bit_o(merged_free_bit),
      .gap_o     (merged_gap)
  );

  sw_vit_acs #(
      .SUM_W   (SUM_W),
      .METRIC_W(SMALL_PM_W),
      .GAP_W   (GAP_W),
      .WORDS   (WORDS),
      .BM_LIMIT(SMALL_BM_MAX)
  ) u_acs (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(1'b0),
      .advance_i (1'b1),
      .valid_i   (merge_valid),
      .sum_i     (merged_sum),
      .free_bit_i(merged_free_bit),
      .gap_i     (merged_gap),
      .updated_o (updated),
      .metric_o  (path_metric),
      .runner_o  (runner_metric),
      .gap_o     (winner_gap),
      .survivor_o(survivor)
  );

  // Every pair of metrics, read as a signed modulo difference, within the bound
  function automatic logic spread_ok(logic [STATES-1:0][SMALL_PM_W-1:0] metric);
    for (int u = 0; u < STATES; u++) begin
      for (int v = 0; v < STATES; v++) begin
        logic signed [SMALL_PM_W-1:0] difference;
        difference = metric[u] - metric[v];
        if (difference > SMALL_PM_W'(SMALL_SPREAD) || difference < -SMALL_PM_W'(SMALL_SPREAD))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // No run of one, and the newest three bits are the state's own
  function automatic logic survivor_ok(lane_mask_t [WORDS-1:0] word, int state);
    logic [WORDS*LANES-1:0] in_time;
    state_bits_t bits;
    bits = state_bits(state);
    for (int index = 0; index < WORDS; index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        in_time[(WORDS-1-index)*LANES+lane] = word[index][lane];
      end
    end
    if (in_time[WORDS*LANES-1-:3] != {bits[0], bits[1], bits[2]}) return 1'b0;
    for (int position = 1; position < WORDS * LANES - 1; position++) begin
      if (in_time[position] != in_time[position-1] && in_time[position] != in_time[position+1]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic survivors_ok;
  always_comb begin
    survivors_ok = 1'b1;
    for (int state = 0; state < STATES; state++) begin
      survivors_ok = survivors_ok && survivor_ok(survivor[state], state);
    end
  end

  // S0 and S1 share their single-step predecessors, and so do S3 and S4, so their metrics
  // differ by one branch metric at most. This makes the spread bound inductive over one
  // merged step: S2 and S5, which each miss one merged predecessor, still reach a state
  // within one branch metric of the best.
  function automatic logic pair_ok(logic [SMALL_PM_W-1:0] first, logic [SMALL_PM_W-1:0] second);
    logic signed [SMALL_PM_W-1:0] difference;
    difference = first - second;
    return difference <= SMALL_PM_W'(SMALL_BM_MAX) && difference >= -SMALL_PM_W'(SMALL_BM_MAX);
  endfunction

  // Merged metrics are sums of four single-step metrics, and the merged branches into S0
  // and S1 (and into S3 and S4) from one state differ only in their last branch
  logic merged_ok;
  always_comb begin
    merged_ok = 1'b1;
    for (int source = 0; source < STATES; source++) begin
      for (int to = 0; to < STATES; to++) begin
        if (path_count(source, to) != 0) begin
          merged_ok = merged_ok && (merged_sum[source][to] <= SUM_W'(STEPS * SMALL_BM_MAX));
        end
      end
      merged_ok = merged_ok && sum_close(merged_sum[source][0], merged_sum[source][1]) &&
          sum_close(merged_sum[source][3], merged_sum[source][4]);
    end
  end

  function automatic logic sum_close(logic [SUM_W-1:0] first, logic [SUM_W-1:0] second);
    return (first >= second) ? (first - second <= SUM_W'(SMALL_BM_MAX)) :
        (second - first <= SUM_W'(SMALL_BM_MAX));
  endfunction

  always_comb begin
    if (rst_n) begin
      assert (!merge_valid || merged_ok);
      assert (spread_ok(path_metric));
      assert (pair_ok(path_metric[0], path_metric[1]) && pair_ok(path_metric[3], path_metric[4]));
      assert (survivors_ok);
    end
  end

endmodule
