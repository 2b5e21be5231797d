// RLL rule B: lengthens runs shorter than d + 1 by flipping a neighbour.
// Each sliced word is walked bit by bit over an eight-bit window whose lower half is the
// previous word, still pending because a left flip can reach three bits back. After the
// walk the pending word is final and leaves as the decision word. Its crossing field holds
// the mid-point ahead of each bit, the PR(a,b,a) value, which sw_detect replaces by the
// sample on PR(a,b,b,a).

`include "sw_assert.svh"

module sw_detect_runs
  import sw_pkg::*;
  import sw_detect_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 soft_rst_i,
    input  sliced_word_t         sliced_i,
    output decision_word_t       decision_o,
    output logic           [2:0] corrections_o
);

  localparam int WINDOW = 2 * LANES;
  localparam int RUN_W = 3;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  // Pending word and run state
  sliced_word_t pend_q;
  lane_mask_t pend_flip_q;
  logic run_value_q;
  logic [RUN_W-1:0] run_length_q;
  logic [RUN_W-1:0] prev_length_q;

  logic [WINDOW-1:0] bits;
  logic [WINDOW-1:0] flipped;
  logic [WINDOW-1:0] flip_b;
  magnitude_t [WINDOW-1:0] magnitude;
  logic [LANES-1:0] near_smaller;
  logic [LANES-1:0] far_smaller;
  logic run_value;
  logic [RUN_W-1:0] run_length;
  logic [RUN_W-1:0] prev_length;

  logic [2:0] corrections;
  decision_word_t decision_q;
  logic [2:0] corrections_q;
  sample_t last_midpoint_q;

  function automatic logic [RUN_W-1:0] saturating_increment(logic [RUN_W-1:0] x);
    return (x == RUN_MAX) ? x : x + 1'b1;
  endfunction

  assign magnitude = {sliced_i.magnitude, pend_q.magnitude};

  // Left neighbour against bit n, for both possible left positions
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      near_smaller[lane] = magnitude[LANES+lane-2] < magnitude[LANES+lane];
      far_smaller[lane]  = magnitude[LANES+lane-3] < magnitude[LANES+lane];
    end
  end

  // Walk
  always_comb begin
    bits = {sliced_i.bits, pend_q.bits};
    flipped = {sliced_i.flip_a, pend_flip_q};
    run_value = run_value_q;
    run_length = run_length_q;
    prev_length = prev_length_q;
    flip_b = '0;

    for (int lane = 0; lane < LANES; lane++) begin
      automatic int n = LANES + lane;
      automatic rll_e rll = sliced_i.mode[lane].rll;
      automatic logic rll_enable = sliced_i.mode[lane].rll_enable;
      automatic logic fresh = sliced_i.mode[lane].fresh;
      automatic logic [RUN_W-1:0] legal = (rll == RLL_D2) ? 3'd3 : 3'd2;
      automatic logic joined = 1'b0;

      if (fresh) begin
        run_value   = bits[n];
        run_length  = 3'd1;
        prev_length = '0;
      end else if (bits[n] == run_value) begin
        run_length = saturating_increment(run_length);
      end else begin
        if (rll_enable) begin
          for (int step = 0; step < 2; step++) begin
            if (!joined && run_length < legal) begin
              automatic logic far = (run_length != 3'd1);
              automatic logic left_flipped = far ? flipped[n-3] : flipped[n-2];
              automatic logic left_smaller = far ? far_smaller[lane] : near_smaller[lane];
              automatic logic left_ok = (prev_length >= legal + 3'd1) && !left_flipped;
              automatic logic right_ok = !flipped[n];

              if (left_ok && (!right_ok || left_smaller)) begin
                if (far) begin
                  bits[n-3] = run_value;
                  flipped[n-3] = 1'b1;
                  flip_b[n-3] = 1'b1;
                end else begin
                  bits[n-2] = run_value;
                  flipped[n-2] = 1'b1;
                  flip_b[n-2] = 1'b1;
                end
                prev_length = prev_length - 1'b1;
                run_length  = run_length + 1'b1;
              end else if (right_ok) begin
                bits[n] = run_value;
                flipped[n] = 1'b1;
                flip_b[n] = 1'b1;
                run_length = run_length + 1'b1;
                joined = 1'b1;
              end
            end
          end
        end

        if (!joined) begin
          prev_length = run_length;
          run_value   = bits[n];
          run_length  = 3'd1;
        end
      end
    end
  end

  // Flips in the word leaving
  always_comb begin
    corrections = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      corrections = corrections + 3'(pend_q.raw[lane] ^ bits[lane]);
    end
  end

  // Pending word and run state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      pend_flip_q <= '0;
      run_value_q <= 1'b0;
      run_length_q <= '0;
      prev_length_q <= '0;
    end else if (soft_rst_i) begin
      pend_q <= '0;
      pend_flip_q <= '0;
      run_value_q <= 1'b0;
      run_length_q <= '0;
      prev_length_q <= '0;
    end else if (sliced_i.valid) begin
      pend_q <= sliced_i;
      pend_q.bits <= bits[WINDOW-1:LANES];
      pend_flip_q <= flipped[WINDOW-1:LANES];
      run_value_q <= run_value;
      run_length_q <= run_length;
      prev_length_q <= prev_length;
    end
  end

  // Decision word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
      corrections_q <= '0;
      last_midpoint_q <= '0;
    end else if (soft_rst_i) begin
      decision_q <= '0;
      corrections_q <= '0;
      last_midpoint_q <= '0;
    end else begin
      decision_q.valid <= sliced_i.valid && pend_q.valid;
      decision_q.index <= pend_q.index;
      decision_q.sample <= pend_q.sample;
      decision_q.crossing <= {pend_q.midpoint[LANES-2:0], last_midpoint_q};
      decision_q.raw <= pend_q.raw;
      decision_q.bits <= bits[LANES-1:0];
      decision_q.corrected <= pend_q.raw ^ bits[LANES-1:0];
      decision_q.defect <= pend_q.defect;
      decision_q.tag <= pend_q.tag;
      corrections_q <= (sliced_i.valid && pend_q.valid) ? corrections : '0;
      if (sliced_i.valid && pend_q.valid) last_midpoint_q <= pend_q.midpoint[LANES-1];
    end
  end

  assign decision_o = decision_q;
  assign corrections_o = corrections_q;

`ifndef SYNTHESIS
  // Run check on the leaving word
  logic check_value_q;
  logic [RUN_W-1:0] check_length_q;
  logic check_value;
  logic [RUN_W-1:0] check_length;
  logic short_unexplained;

  always_comb begin
    check_value = check_value_q;
    check_length = check_length_q;
    short_unexplained = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      automatic rll_e rll = pend_q.mode[lane].rll;
      automatic logic rll_enable = pend_q.mode[lane].rll_enable;
      automatic logic fresh = pend_q.mode[lane].fresh;
      automatic logic [RUN_W-1:0] legal = (rll == RLL_D2) ? 3'd3 : 3'd2;
      if (fresh) begin
        check_value  = bits[lane];
        check_length = 3'd1;
      end else if (bits[lane] == check_value) begin
        check_length = saturating_increment(check_length);
      end else begin
        if (rll_enable && check_length < legal && !pend_q.flip_a[lane]) begin
          short_unexplained = 1'b1;
        end
        check_value  = bits[lane];
        check_length = 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_value_q  <= 1'b0;
      check_length_q <= '0;
    end else if (soft_rst_i) begin
      check_value_q  <= 1'b0;
      check_length_q <= '0;
    end else if (sliced_i.valid && pend_q.valid) begin
      check_value_q  <= check_value;
      check_length_q <= check_length;
    end
  end

  // A short run survives only when a rule-A flip closes it
  `SW_ASSERT(short_run_closed_by_rule_a, (sliced_i.valid && pend_q.valid) |-> !short_unexplained)
`endif

  // No bit flipped by both rules
  `SW_ASSERT(rules_never_overlap,
             !sliced_i.valid || ((flip_b & {sliced_i.flip_a, pend_flip_q}) == '0))
  `SW_ASSERT(window_stays_pending, !sliced_i.valid || pend_q.valid || (flip_b[LANES-1:0] == '0))
  `SW_ASSERT_KNOWN(decision_valid_known, decision_q.valid)

endmodule
