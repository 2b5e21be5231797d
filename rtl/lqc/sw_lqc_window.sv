// Lane sums and window accumulators of the lock-quality check.
// The first stage clips and squares the errors of the used lanes of a word, the second
// adds the word into the open window and closes the window when its count reaches W. A
// closing word leaves with the window's sums, every other word with its own control fields
// only.

`include "sw_assert.svh"

module sw_lqc_window
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input  logic      clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      soft_rst_i,
    input  lqc_word_t word_i,
    output lqc_sums_t sums_o
);

  localparam int MAGNITUDE_W = SQUARE_W / 2;

  typedef logic [SQUARE_W-1:0] square_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the errors go on as their squares
  lqc_word_t word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  square_t [LANES-1:0] square_q;
  logic [LANES-1:0][MAGNITUDE_W-1:0] magnitude;

  logic [WORD_COUNT_W-1:0] count_q;
  logic signed [S1_W-1:0] s1_q;
  logic [S2_W-1:0] s2_q;
  logic [LANE_COUNT_W-1:0] lanes_q;
  logic [LANE_COUNT_W-1:0] mean_lanes_q;
  logic signed [P_W-1:0] phase_q;
  logic [LANE_COUNT_W-1:0] phase_count_q;
  logic [LANE_COUNT_W-1:0] violations_q;
  bit_index_t first_q;
  logic acquiring_q;
  logic defect_q;
  logic [BURST_COUNT_W-1:0] bursts_q;
  logic [BURST_COUNT_W-1:0] bursts_start;
  logic [WORD_S2_W-1:0] before_s2_q;
  logic [LANE_W:0] before_lanes_q;
  lqc_sums_t sums_q, sums_d;

  logic fresh;
  logic [WORD_COUNT_W-1:0] count_next;
  logic [WORD_COUNT_W:0] window_words;
  logic signed [WORD_S1_W-1:0] word_s1;
  logic [WORD_S2_W-1:0] word_s2;
  logic [LANE_W:0] word_lanes;
  logic [LANE_W:0] word_mean_lanes;
  logic [PAIR_S2_W-1:0] pair_s2;
  logic [PAIR_LANES_W-1:0] pair_lanes;
  logic [PAIR_S2_W-1:0] pair_bound;
  logic [PAIR_S2_W-1:0] limit_lanes;
  logic burst;

  // Clip and square
  always_comb begin
    logic signed [ERROR_W-1:0] error;
    for (int lane = 0; lane < LANES; lane++) begin
      error = $signed(word_i.error[lane]);
      if (error > ERROR_W'(ERROR_CLIP) || error < -ERROR_W'(ERROR_CLIP)) begin
        magnitude[lane] = MAGNITUDE_W'(ERROR_CLIP);
      end else if (error < 0) begin
        magnitude[lane] = MAGNITUDE_W'(-error);
      end else begin
        magnitude[lane] = MAGNITUDE_W'(error);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q   <= '0;
      square_q <= '0;
    end else if (soft_rst_i) begin
      word_q   <= '0;
      square_q <= '0;
    end else begin
      word_q <= word_i;
      for (int lane = 0; lane < LANES; lane++) begin
        square_q[lane] <= square_t'(magnitude[lane]) * square_t'(magnitude[lane]);
      end
    end
  end

  // Word sums over used lanes
  always_comb begin
    word_s1 = '0;
    word_s2 = '0;
    word_lanes = '0;
    word_mean_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (word_q.mean_used[lane]) begin
        word_s1 = word_s1 + WORD_S1_W'($signed(word_q.mean[lane]));
        word_mean_lanes = word_mean_lanes + 1'b1;
      end
      if (word_q.used[lane]) begin
        word_s2 = word_s2 + WORD_S2_W'(square_q[lane]);
        word_lanes = word_lanes + 1'b1;
      end
    end
  end

  // Burst over this word and the one before
  assign pair_s2 = PAIR_S2_W'(word_s2) + PAIR_S2_W'(before_s2_q);
  assign pair_lanes = PAIR_LANES_W'(word_lanes) + PAIR_LANES_W'(before_lanes_q);
  assign limit_lanes = PAIR_S2_W'(word_q.cfg.msq_limit) * PAIR_S2_W'(pair_lanes);
  assign pair_bound = word_q.viterbi ? (limit_lanes << 5) + (limit_lanes << 4) : limit_lanes << 7;
  assign burst = pair_s2 > pair_bound;

  // Accumulate and close
  assign bursts_start = fresh ? '0 : bursts_q;
  assign fresh = word_q.restart || count_q == '0;
  assign count_next = (fresh ? '0 : count_q) + 1'b1;
  assign window_words = (WORD_COUNT_W + 1)'(1) << word_q.cfg.window_shift;

  always_comb begin
    sums_d = '0;
    sums_d.valid = word_q.valid;
    sums_d.restart = word_q.restart;
    sums_d.frame_switch = word_q.frame_switch;
    sums_d.close = word_q.valid && ((WORD_COUNT_W + 1)'(count_next) >= window_words);
    sums_d.index = word_q.index;
    sums_d.lock_state = word_q.lock_state;
    sums_d.lost = word_q.lost;
    sums_d.offset = word_q.offset;
    sums_d.cfg = word_q.cfg;
    sums_d.first = fresh ? word_q.index : first_q;
    sums_d.words = count_next;
    sums_d.acquiring = (!fresh && acquiring_q) || !locked(word_q.lock_state) || word_q.lost;
    sums_d.defect = (!fresh && defect_q) || word_q.defect;
    sums_d.burst = word_q.valid && burst;
    sums_d.bursts = bursts_start + BURST_COUNT_W'(burst && bursts_start != '1);
    sums_d.s1 = (fresh ? '0 : s1_q) + S1_W'(word_s1);
    sums_d.s2 = (fresh ? '0 : s2_q) + S2_W'(word_s2);
    sums_d.lanes = (fresh ? '0 : lanes_q) + LANE_COUNT_W'(word_lanes);
    sums_d.mean_lanes = (fresh ? '0 : mean_lanes_q) + LANE_COUNT_W'(word_mean_lanes);
    sums_d.phase = (fresh ? '0 : phase_q) + P_W'($signed(word_q.phase_sum));
    sums_d.phase_count = (fresh ? '0 : phase_count_q) + LANE_COUNT_W'(word_q.phase_count);
    sums_d.violations = (fresh ? '0 : violations_q) + LANE_COUNT_W'(word_q.violations);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      s1_q <= '0;
      s2_q <= '0;
      lanes_q <= '0;
      mean_lanes_q <= '0;
      phase_q <= '0;
      phase_count_q <= '0;
      violations_q <= '0;
      first_q <= '0;
      acquiring_q <= 1'b0;
      defect_q <= 1'b0;
      bursts_q <= '0;
      before_s2_q <= '0;
      before_lanes_q <= '0;
      sums_q <= '0;
    end else if (soft_rst_i) begin
      count_q <= '0;
      s1_q <= '0;
      s2_q <= '0;
      lanes_q <= '0;
      mean_lanes_q <= '0;
      phase_q <= '0;
      phase_count_q <= '0;
      violations_q <= '0;
      first_q <= '0;
      acquiring_q <= 1'b0;
      defect_q <= 1'b0;
      bursts_q <= '0;
      before_s2_q <= '0;
      before_lanes_q <= '0;
      sums_q <= '0;
    end else begin
      sums_q <= sums_d;
      if (word_q.valid) begin
        count_q <= sums_d.close ? '0 : count_next;
        s1_q <= sums_d.s1;
        s2_q <= sums_d.s2;
        lanes_q <= sums_d.lanes;
        mean_lanes_q <= sums_d.mean_lanes;
        phase_q <= sums_d.phase;
        phase_count_q <= sums_d.phase_count;
        violations_q <= sums_d.violations;
        first_q <= sums_d.first;
        acquiring_q <= sums_d.acquiring;
        defect_q <= sums_d.defect;
        bursts_q <= sums_d.bursts;
        before_s2_q <= word_s2;
        before_lanes_q <= word_lanes;
      end
    end
  end

  assign sums_o = sums_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(WindowNeverOverruns_A, count_q < WORD_COUNT_W'(2 ** LQC_WINDOW_SHIFT_MAX))
  `SW_ASSERT(
      WindowShiftClamped_A,
      !word_q.valid || (word_q.cfg.window_shift >= 3'(LQC_WINDOW_SHIFT_MIN) && word_q.cfg.window_shift <= 3'(LQC_WINDOW_SHIFT_MAX)))
  `SW_ASSERT(LanesWithinWindow_A, !sums_q.valid || sums_q.lanes <= LANE_COUNT_W'(LANES * 32))
  `SW_ASSERT(PairBoundExact_A,
             32'(pair_bound) == 32'(word_q.cfg.msq_limit) * 32'(pair_lanes)
                                * (word_q.viterbi ? 32'(BURST_SCALE_VITERBI) : 32'(BURST_SCALE_THRESHOLD)))
  `SW_ASSERT_KNOWN(SumsValidKnown_A, sums_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
