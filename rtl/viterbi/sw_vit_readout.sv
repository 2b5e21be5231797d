// Best state, decided word and amplitude margin of the Viterbi detector

`include "sw_assert.svh"

module sw_vit_readout
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        soft_rst_i,
    input  logic                                        updated_i,
    input  logic         [STATES-1:0][        PM_W-1:0] metric_i,
    input  logic         [STATES-1:0][        PM_W-1:0] runner_i,
    input  logic         [STATES-1:0][VIT_MARGIN_W-1:0] gap_i,
    input  lane_mask_t   [STATES-1:0][  SURV_WORDS-1:0] survivor_i,
    input  logic                                        meta_valid_i,
    input  vit_meta_t                                   meta_i,
    output lane_mask_t                                  decided_o,
    output detect_word_t                                detect_o,
    output vit_margin_t                                 margin_o
);

  logic [STATES-1:0][STATES-1:0] beats;
  logic [STATES-1:0] best;
  detect_word_t detect_q;
  logic best_valid_q;
  logic [PM_W-1:0] best_metric_q;
  logic [PM_W-1:0] best_runner_q;
  logic [VIT_MARGIN_W-1:0] best_gap_q;
  vit_margin_t margin_q;

  // Smallest metric by modulo subtraction, the lower state on a tie
  always_comb begin
    beats = '0;
    for (int u = 0; u < STATES; u++) begin
      for (int v = u + 1; v < STATES; v++) begin
        logic [PM_W-1:0] difference;
        difference  = metric_i[u] - metric_i[v];
        beats[u][v] = difference[PM_W-1] || (difference == '0);
        beats[v][u] = !beats[u][v];
      end
    end
    for (int u = 0; u < STATES; u++) begin
      best[u] = 1'b1;
      for (int v = 0; v < STATES; v++) begin
        if (v != u) best[u] = best[u] && beats[u][v];
      end
    end
  end

  // Oldest survivor word of the best state
  always_comb begin
    decided_o = '0;
    for (int state = 0; state < STATES; state++) begin
      if (best[state]) decided_o = decided_o | survivor_i[state][SURV_WORDS-1];
    end
  end

  // Decided word, one clock after the ACS of the word eleven words later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_q <= '0;
    end else if (soft_rst_i) begin
      detect_q <= '0;
    end else begin
      detect_q.valid <= updated_i && meta_valid_i;
      detect_q.index <= meta_i.index;
      detect_q.bits  <= decided_o;
      detect_q.erase <= meta_i.defect;
      detect_q.tag   <= meta_i.tag;
    end
  end

  // Margin inputs at the best state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
    end else if (soft_rst_i) begin
      best_valid_q <= 1'b0;
    end else begin
      best_valid_q <= updated_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (updated_i) begin
      best_metric_q <= '0;
      best_runner_q <= '0;
      best_gap_q <= '0;
      for (int state = 0; state < STATES; state++) begin
        if (best[state]) begin
          best_metric_q <= metric_i[state];
          best_runner_q <= runner_i[state];
          best_gap_q <= gap_i[state];
        end
      end
    end
  end

  // Runner-up distance or parallel gap, whichever is smaller
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_q <= '0;
    end else if (soft_rst_i) begin
      margin_q <= '0;
    end else begin
      logic [PM_W-1:0] distance;
      logic [VIT_MARGIN_W-1:0] margin;
      distance = best_runner_q - best_metric_q;
      margin = (distance > PM_W'(MARGIN_MAX)) ? VIT_MARGIN_W'(MARGIN_MAX) : VIT_MARGIN_W'(distance);
      margin_q.valid  <= best_valid_q;
      margin_q.margin <= (best_gap_q < margin) ? best_gap_q : margin;
    end
  end

  assign detect_o = detect_q;
  assign margin_o = margin_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(one_best_state, $onehot(best) || $isunknown(metric_i))
  `SW_ASSERT_KNOWN(detect_valid_known, detect_o.valid)
  `SW_ASSERT_KNOWN(margin_valid_known, margin_o.valid)
  `SW_ASSERT(runner_not_below_winner, best_valid_q |-> !distance_negative(best_runner_q,
                                                                          best_metric_q))
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic distance_negative(logic [PM_W-1:0] runner, logic [PM_W-1:0] metric);
    logic [PM_W-1:0] difference;
    difference = runner - metric;
    return difference[PM_W-1];
  endfunction

endmodule
