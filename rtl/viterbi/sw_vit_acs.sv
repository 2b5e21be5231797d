// Add-compare-select over the merged trellis with register-exchange survivors.
// Each state takes the best of its five or six four-step candidates in one clock. Metrics
// are kept modulo 2^PM_W and compared by subtraction, which is exact because the spread
// bound on the unit page keeps every compared pair within half the modulus. The survivor
// of each state is the winner's survivor shifted by one word.

`include "sw_assert.svh"

module sw_vit_acs
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter int SUM_W    = BM_W + 2,
    parameter int METRIC_W = PM_W,
    parameter int GAP_W    = VIT_MARGIN_W,
    parameter int WORDS    = SURV_WORDS,
    parameter int BM_LIMIT = BM_MAX
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             soft_rst_i,
    input  logic                                             advance_i,
    input  logic                                             valid_i,
    input  logic       [STATES-1:0][  STATES-1:0][SUM_W-1:0] sum_i,
    input  logic       [STATES-1:0][  STATES-1:0]            free_bit_i,
    input  logic       [STATES-1:0][  STATES-1:0][GAP_W-1:0] gap_i,
    output logic                                             updated_o,
    output logic       [STATES-1:0][METRIC_W-1:0]            metric_o,
    output logic       [STATES-1:0][METRIC_W-1:0]            runner_o,
    output logic       [STATES-1:0][   GAP_W-1:0]            gap_o,
    output lane_mask_t [STATES-1:0][   WORDS-1:0]            survivor_o
);

  localparam int SPREAD_MAX = SPREAD_STEPS * BM_LIMIT;

  logic update;
  logic updated_q;
  logic [STATES-1:0][METRIC_W-1:0] metric_q;
  logic [STATES-1:0][METRIC_W-1:0] metric_d;
  logic [STATES-1:0][METRIC_W-1:0] runner_q;
  logic [STATES-1:0][METRIC_W-1:0] runner_d;
  logic [STATES-1:0][GAP_W-1:0] gap_q;
  logic [STATES-1:0][GAP_W-1:0] gap_d;
  lane_mask_t [STATES-1:0][WORDS-1:0] survivor_q;
  lane_mask_t [STATES-1:0][WORDS-1:0] survivor_d;

  assign update = advance_i && valid_i;

  // Survivor after a reset: a legal sequence ending in the state's own bits
  function automatic lane_mask_t [WORDS-1:0] reset_survivor(int state);
    lane_mask_t [WORDS-1:0] survivor;
    logic fill;
    state_bits_t bits;
    bits = state_bits(state);
    fill = bits[2];
    survivor = {(WORDS * LANES) {fill}};
    survivor[0][3] = bits[0];
    survivor[0][2] = bits[1];
    survivor[0][1] = bits[2];
    return survivor;
  endfunction

  for (genvar to = 0; to < STATES; to++) begin : g_state
    logic [STATES-1:0] exists;
    logic [STATES-1:0][METRIC_W-1:0] candidate;
    logic [STATES-1:0][STATES-1:0] beats;
    logic [STATES-1:0] winner;
    logic [STATES-1:0] runner_up;
    lane_mask_t new_word;

    // Candidates from the merged predecessors
    always_comb begin
      for (int source = 0; source < STATES; source++) begin
        exists[source] = (path_count(source, to) != 0);
        candidate[source] = metric_q[source] + METRIC_W'(sum_i[source][to]);
      end
    end

    // beats[u][v]: candidate u wins against v by modulo subtraction, the lower state on a tie
    always_comb begin
      beats = '0;
      for (int u = 0; u < STATES; u++) begin
        for (int v = u + 1; v < STATES; v++) begin
          logic [METRIC_W-1:0] difference;
          difference = candidate[u] - candidate[v];
          if (difference[METRIC_W-1] || difference == '0) begin
            beats[u][v] = 1'b1;
          end
          beats[v][u] = !beats[u][v];
        end
      end
    end

    // Winner beats every other candidate, the runner-up loses to exactly one
    always_comb begin
      for (int u = 0; u < STATES; u++) begin
        logic [2:0] losses;
        losses = '0;
        for (int v = 0; v < STATES; v++) begin
          if (v != u && exists[v] && beats[v][u]) losses = losses + 1'b1;
        end
        winner[u] = exists[u] && (losses == 3'd0);
        runner_up[u] = exists[u] && (losses == 3'd1);
      end
    end

    // Selection
    always_comb begin
      state_bits_t bits;
      logic free_bit;
      bits = state_bits(to);
      metric_d[to] = '0;
      runner_d[to] = '0;
      gap_d[to] = '0;
      free_bit = 1'b0;
      survivor_d[to] = '0;
      for (int source = 0; source < STATES; source++) begin
        if (winner[source]) begin
          metric_d[to] = metric_d[to] | candidate[source];
          gap_d[to] = gap_d[to] | gap_i[source][to];
          free_bit = free_bit | free_bit_i[source][to];
          survivor_d[to][WORDS-1:1] = survivor_d[to][WORDS-1:1] | survivor_q[source][WORDS-2:0];
        end
        if (runner_up[source]) begin
          runner_d[to] = runner_d[to] | candidate[source];
        end
      end
      new_word = {bits[0], bits[1], bits[2], free_bit};
      survivor_d[to][0] = new_word;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        metric_q[to]   <= '0;
        survivor_q[to] <= reset_survivor(to);
      end else if (soft_rst_i) begin
        metric_q[to]   <= '0;
        survivor_q[to] <= reset_survivor(to);
      end else if (update) begin
        metric_q[to]   <= metric_d[to];
        survivor_q[to] <= survivor_d[to];
      end
    end

    // Margin inputs carry no control meaning and are read only after an update
    always_ff @(posedge clk_i) begin
      if (update) begin
        runner_q[to] <= runner_d[to];
        gap_q[to] <= gap_d[to];
      end
    end

    // The disable iff of the assertion macros reads rst_ni as a synchronous signal
    /* verilator lint_off SYNCASYNCNET */
    `SW_ASSERT(one_winner, update |-> $onehot(winner))
    `SW_ASSERT(one_runner_up, update |-> $onehot(runner_up))
    `SW_ASSERT(survivor_ends_in_state, survivor_q[to][0][3:1] == {bits_of_state(to)})
    `SW_ASSERT(survivor_legal, survivor_is_legal(survivor_q[to]))
    /* verilator lint_on SYNCASYNCNET */
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updated_q <= 1'b0;
    end else if (soft_rst_i) begin
      updated_q <= 1'b0;
    end else begin
      updated_q <= update;
    end
  end

  assign updated_o  = updated_q;
  assign metric_o   = metric_q;
  assign runner_o   = runner_q;
  assign gap_o      = gap_q;
  assign survivor_o = survivor_q;

  // Lane order of the newest word: lane 3 is the newest bit
  function automatic logic [2:0] bits_of_state(int state);
    state_bits_t bits;
    bits = state_bits(state);
    return {bits[0], bits[1], bits[2]};
  endfunction

  // No run of one anywhere in a survivor
  function automatic logic survivor_is_legal(lane_mask_t [WORDS-1:0] survivor);
    logic [WORDS*LANES-1:0] in_time;
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        in_time[(WORDS-1-word)*LANES+lane] = survivor[word][lane];
      end
    end
    for (int position = 1; position < WORDS * LANES - 1; position++) begin
      if (in_time[position] != in_time[position-1] && in_time[position] != in_time[position+1]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Spread of the stored metrics, by modulo difference
  function automatic logic spread_ok(logic [STATES-1:0][METRIC_W-1:0] metric);
    for (int u = 0; u < STATES; u++) begin
      for (int v = 0; v < STATES; v++) begin
        logic signed [METRIC_W-1:0] difference;
        difference = metric[u] - metric[v];
        if (difference > METRIC_W'(SPREAD_MAX) || difference < -METRIC_W'(SPREAD_MAX)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // S0 and S1 share their single-step predecessors, and so do S3 and S4
  function automatic logic pair_ok(logic [METRIC_W-1:0] first, logic [METRIC_W-1:0] second);
    logic signed [METRIC_W-1:0] difference;
    difference = first - second;
    return difference <= METRIC_W'(BM_LIMIT) && difference >= -METRIC_W'(BM_LIMIT);
  endfunction

  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(updated_known, updated_o)
  `SW_ASSERT(metric_spread_bounded, spread_ok(metric_q))
  `SW_ASSERT(sibling_metrics_close, pair_ok(metric_q[0], metric_q[1]) && pair_ok(metric_q[3],
                                                                                 metric_q[4]))
  /* verilator lint_on SYNCASYNCNET */

endmodule
