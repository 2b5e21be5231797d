// Run-length histograms of the decided bits. Each valid word is walked lane by lane against
// the run carried over from earlier words, a run closed by a clean bit after a clean start
// becomes an event, and the events are summed per bin into saturating counters. An index
// gap, a reset or a clear restarts the walk, so the first run after it is never counted.

module sw_qmon_runs
  import sw_pkg::*;
  import sw_qmon_pkg::*;
#(
    parameter int BIN_COUNT_W = HIST_COUNT_W
) (
    input logic clk_i,
    // Assertions sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic clear_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the switch tag is not needed here
    input detect_word_t detect_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [HIST_BINS-1:0][BIN_COUNT_W-1:0] mark_bins_o,
    output logic [HIST_BINS-1:0][BIN_COUNT_W-1:0] space_bins_o
);

  `include "sw_assert.svh"

  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(HIST_BINS);
  localparam logic [INDEX_W-1:0] WORD_STEP = INDEX_W'(LANES);
  localparam int SUM_W = HIST_INC_W + 1;

  typedef logic [HIST_BINS-1:0][HIST_INC_W-1:0] bin_inc_t;

  // Input stage
  logic word_valid_q;
  bit_index_t word_index_q;
  lane_mask_t word_bits_q;
  lane_mask_t word_erase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_index_q <= '0;
      word_bits_q  <= '0;
      word_erase_q <= '0;
    end else begin
      word_valid_q <= detect_i.valid && !clear_i;
      if (detect_i.valid) begin
        word_index_q <= detect_i.index;
        word_bits_q  <= detect_i.bits;
        word_erase_q <= detect_i.erase;
      end
    end
  end

  // Walk state: the current run and its neighbours
  logic seen_q;
  bit_index_t last_index_q;
  logic value_q;
  logic [RUN_W-1:0] length_q;
  logic clean_run_q;
  logic clean_bit_q;

  logic seen;
  logic value;
  logic [RUN_W-1:0] length;
  logic clean_run;
  logic clean_bit;
  run_event_t [LANES-1:0] events;

  always_comb begin
    seen = seen_q && word_index_q == last_index_q + WORD_STEP;
    value = value_q;
    length = length_q;
    clean_run = clean_run_q;
    clean_bit = clean_bit_q;
    events = '0;

    for (int lane = 0; lane < LANES; lane++) begin
      if (!seen) begin
        seen = 1'b1;
        value = word_bits_q[lane];
        length = RUN_W'(1);
        clean_run = 1'b0;
      end else if (word_bits_q[lane] == value) begin
        length = (length == RUN_MAX) ? RUN_MAX : length + 1'b1;
        clean_run = clean_run && !word_erase_q[lane];
      end else begin
        events[lane].valid = clean_run && !word_erase_q[lane];
        events[lane].mark = value;
        events[lane].length = length;
        value = word_bits_q[lane];
        length = RUN_W'(1);
        clean_run = clean_bit && !word_erase_q[lane];
      end
      clean_bit = !word_erase_q[lane];
    end
  end

  run_event_t [LANES-1:0] events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      last_index_q <= '0;
      value_q <= 1'b0;
      length_q <= '0;
      clean_run_q <= 1'b0;
      clean_bit_q <= 1'b0;
      events_q <= '0;
    end else if (clear_i) begin
      seen_q   <= 1'b0;
      events_q <= '0;
    end else begin
      events_q <= word_valid_q ? events : '0;
      if (word_valid_q) begin
        seen_q <= 1'b1;
        last_index_q <= word_index_q;
        value_q <= value;
        length_q <= length;
        clean_run_q <= clean_run;
        clean_bit_q <= clean_bit;
      end
    end
  end

  // Increments per bin
  logic [HIST_BINS-1:0][SUM_W-1:0] mark_sum;
  logic [HIST_BINS-1:0][SUM_W-1:0] space_sum;
  bin_inc_t mark_inc_q;
  bin_inc_t space_inc_q;

  always_comb begin
    mark_sum  = '0;
    space_sum = '0;
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (events_q[lane].valid && 32'(events_q[lane].length) == bin + 1) begin
          if (events_q[lane].mark) begin
            mark_sum[bin] = mark_sum[bin] + 1'b1;
          end else begin
            space_sum[bin] = space_sum[bin] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_inc_q  <= '0;
      space_inc_q <= '0;
    end else if (clear_i) begin
      mark_inc_q  <= '0;
      space_inc_q <= '0;
    end else begin
      for (int bin = 0; bin < HIST_BINS; bin++) begin
        mark_inc_q[bin]  <= mark_sum[bin][HIST_INC_W-1:0];
        space_inc_q[bin] <= space_sum[bin][HIST_INC_W-1:0];
      end
    end
  end

  // Saturating bins
  logic [HIST_BINS-1:0][BIN_COUNT_W-1:0] mark_bins_q;
  logic [HIST_BINS-1:0][BIN_COUNT_W-1:0] space_bins_q;
  logic [HIST_BINS-1:0][  BIN_COUNT_W:0] mark_next;
  logic [HIST_BINS-1:0][  BIN_COUNT_W:0] space_next;

  always_comb begin
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      mark_next[bin]  = {1'b0, mark_bins_q[bin]} + (BIN_COUNT_W + 1)'(mark_inc_q[bin]);
      space_next[bin] = {1'b0, space_bins_q[bin]} + (BIN_COUNT_W + 1)'(space_inc_q[bin]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_bins_q  <= '0;
      space_bins_q <= '0;
    end else if (clear_i) begin
      mark_bins_q  <= '0;
      space_bins_q <= '0;
    end else begin
      for (int bin = 0; bin < HIST_BINS; bin++) begin
        mark_bins_q[bin]  <= mark_next[bin][BIN_COUNT_W] ? '1 : mark_next[bin][BIN_COUNT_W-1:0];
        space_bins_q[bin] <= space_next[bin][BIN_COUNT_W] ? '1 : space_next[bin][BIN_COUNT_W-1:0];
      end
    end
  end

  assign mark_bins_o  = mark_bins_q;
  assign space_bins_o = space_bins_q;

  // Assertions
  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_bin_checks
    `SW_ASSERT(MarkIncFits_A, mark_sum[bin] <= SUM_W'(2))
    `SW_ASSERT(SpaceIncFits_A, space_sum[bin] <= SUM_W'(2))
    `SW_ASSERT(MarkNeverWraps_A, !clear_i |=> mark_bins_q[bin] >= $past(mark_bins_q[bin]))
    `SW_ASSERT(SpaceNeverWraps_A, !clear_i |=> space_bins_q[bin] >= $past(space_bins_q[bin]))
  end
  `SW_ASSERT(RunLengthNonZero_A, !seen_q || length_q != '0)
  `SW_ASSERT_KNOWN(BinsKnown_A, {mark_bins_o, space_bins_o})

endmodule
