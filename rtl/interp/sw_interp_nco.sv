// Time accumulator of the interpolator
//
// t is the time of the next bit instant in samples from the start of the current word.
// For each valid word the candidates t + O_j come from registered sums of gaps, every
// candidate below 4 is an instant, and t advances to the first candidate not taken,
// minus 4, plus the pending kick. The operand register is loaded through the same
// five-way select, so the loop holds one adder, a carry-save stage and the selects.

module sw_interp_nco (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           clear_i,
    input  logic                                                           word_valid_i,
    input  sw_pkg::nco_period_t                                            active_i,
    input  sw_pkg::nco_period_t                                            other_i,
    input  logic                                                           phase_old_i,
    input  logic                                                           phase_new_i,
    input  logic                                                           kick_valid_i,
    input  logic signed         [    sw_pkg::KICK_W-1:0]                   kick_i,
    input  logic                                                           kick_clear_i,
    input  logic                                                           arm_i,
    input  sw_pkg::bit_index_t                                             boundary_i,
    input  logic                                                           cancel_i,
    output logic                                                           switch_o,
    output logic                                                           armed_o,
    output sw_pkg::bit_index_t                                             index_o,
    output logic signed         [sw_pkg::NCO_TIME_W-1:0]                   time_o,
    output logic                [     sw_pkg::LANES-1:0]                   lane_valid_o,
    output logic signed         [     sw_pkg::LANES-1:0][             2:0] lane_position_o,
    output logic                [     sw_pkg::LANES-1:0][sw_pkg::MU_W-1:0] lane_mu_o,
    output logic                [     sw_pkg::LANES-1:0]                   lane_tag_o,
    output logic                                                           clamp_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int PRODUCT_W = KICK_W + NCO_W + 1;
  localparam int KICK_SUM_W = NCO_KICK_SUM_W;
  localparam int TIME_INT_W = NCO_TIME_W - NCO_FRAC_W;
  localparam logic signed [NCO_SUM_W-1:0] WORD_TIME = NCO_SUM_W'(4 << NCO_FRAC_W);
  localparam logic signed [KICK_SUM_W-1:0] KICK_MAX = KICK_SUM_W'((1 << (KICK_SUM_W - 1)) - 1);
  localparam logic signed [KICK_SUM_W-1:0] KICK_MIN = -KICK_SUM_W'(1 << (KICK_SUM_W - 1));

  logic armed_q;
  bit_index_t boundary_q;
  nco_operands_t operands_q;
  logic signed [NCO_TIME_W-1:0] time_q;
  logic signed [KICK_SUM_W-1:0] kick_applied_q;

  // Kick in samples and its limit. Both outcomes of the word valid are formed, so the
  // late valid only picks one at the end.
  logic signed [PRODUCT_W-1:0] kick_product_q;
  logic signed [KICK_SUM_W-1:0] kick_sum_q;
  logic signed [KICK_SUM_W-1:0] kick_step;
  logic signed [KICK_SUM_W:0] held_total;
  logic signed [KICK_SUM_W:0] fresh_total;
  logic signed [KICK_SUM_W-1:0] held_sum;
  logic signed [KICK_SUM_W-1:0] fresh_sum;
  logic signed [KICK_SUM_W-1:0] kick_limit;
  logic signed [KICK_SUM_W-1:0] held_applied;
  logic signed [KICK_SUM_W-1:0] fresh_applied;

  function automatic logic signed [KICK_SUM_W-1:0] saturate(logic signed [KICK_SUM_W:0] value);
    if (value > (KICK_SUM_W + 1)'(KICK_MAX)) return KICK_MAX;
    if (value < (KICK_SUM_W + 1)'(KICK_MIN)) return KICK_MIN;
    return KICK_SUM_W'(value);
  endfunction

  assign kick_step = KICK_SUM_W'(kick_product_q >>> NCO_W);
  assign held_total = (KICK_SUM_W + 1)'(kick_sum_q) - (KICK_SUM_W + 1)'(kick_step);
  assign fresh_total = -(KICK_SUM_W + 1)'(kick_step);
  assign held_sum = saturate(held_total);
  assign fresh_sum = saturate(fresh_total);

  // The smallest gap that can lie behind the next instant is T, or while a switch is
  // armed the smaller of the upper half of T and the new period
  always_comb begin
    kick_limit = active_i.limit_period;
    if (armed_q) begin
      kick_limit = active_i.limit_upper > other_i.limit_period ? active_i.limit_upper :
          other_i.limit_period;
    end
  end

  assign held_applied  = held_sum < kick_limit ? kick_limit : held_sum;
  assign fresh_applied = fresh_sum < kick_limit ? kick_limit : fresh_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_product_q <= '0;
      kick_sum_q <= '0;
      kick_applied_q <= '0;
    end else if (clear_i || kick_clear_i) begin
      kick_product_q <= '0;
      kick_sum_q <= '0;
      kick_applied_q <= '0;
    end else begin
      kick_product_q <= kick_valid_i ? PRODUCT_W'(kick_i) * $signed(
          {1'b0, NCO_W'(active_i.multiple[0])}
      ) : '0;
      kick_sum_q <= word_valid_i ? fresh_sum : held_sum;
      kick_applied_q <= word_valid_i ? fresh_applied : held_applied;
    end
  end

  // Sets for the next word: plain active, plain other and mixed with bit B at candidate m
  logic signed [LANES-1:0][NCO_SUM_W-1:0] plain_active;
  logic signed [LANES-1:0][NCO_SUM_W-1:0] plain_other;
  logic signed [NCO_SUM_W-1:0] switch_term;
  logic signed [LANES:1][LANES-1:0][NCO_SUM_W-1:0] mixed;

  for (genvar j = 0; j < LANES; j++) begin : g_plain
    assign plain_active[j] = $signed({1'b0, active_i.multiple[j]}) - WORD_TIME;
    assign plain_other[j]  = $signed({1'b0, other_i.multiple[j]}) - WORD_TIME;
  end

  assign switch_term = (phase_new_i ? NCO_SUM_W'(other_i.half) : '0) -
      (phase_old_i ? NCO_SUM_W'(active_i.half) : '0) - WORD_TIME;

  // Candidate j + 1 lies j + 1 - m periods of the new rate past bit B
  for (genvar m = 1; m <= LANES; m++) begin : g_mixed
    for (genvar j = 0; j < LANES; j++) begin : g_candidate
      if (j + 1 < m) begin : g_before
        assign mixed[m][j] = plain_active[j];
      end else if (j + 1 == m) begin : g_at
        assign mixed[m][j] = $signed({1'b0, active_i.multiple[m-1]}) + switch_term;
      end else begin : g_after
        assign mixed[m][j] = $signed(
            {1'b0, active_i.multiple[m-1]}
        ) + switch_term + $signed(
            {1'b0, other_i.multiple[j-m]}
        );
      end
    end
  end

  function automatic nco_operands_t operands_of(
      nco_set_t set, nco_operands_t plain, nco_operands_t swapped,
      logic signed [LANES:1][LANES-1:0][NCO_SUM_W-1:0] sums, logic clamped);
    nco_operands_t result;
    result = plain;
    if (set.kind == NCO_SET_OTHER) begin
      result = swapped;
    end else if (set.kind == NCO_SET_MIXED) begin
      result.position = set.position;
      result.clamped  = clamped;
      result.offset   = sums[set.position];
    end
    return result;
  endfunction

  nco_operands_t active_set;
  nco_operands_t other_set;

  assign active_set = '{position: 3'd0, clamped: active_i.clamped, offset: plain_active};
  assign other_set  = '{position: 3'd0, clamped: other_i.clamped, offset: plain_other};

  // Candidates, the only adders on the loop
  logic signed [LANES-1:0][NCO_SUM_W-1:0] candidate;
  logic signed [LANES:0][NCO_SUM_W-1:0] advanced;
  logic [LANES-1:0] take;
  logic signed [TIME_INT_W-1:0] time_whole;

  assign time_whole = time_q[NCO_TIME_W-1:NCO_FRAC_W];
  assign take[0] = time_whole < TIME_INT_W'(4);
  assign advanced[0] = NCO_SUM_W'(time_q) - WORD_TIME + NCO_SUM_W'(kick_applied_q);

  for (genvar j = 0; j < LANES; j++) begin : g_candidate
    assign candidate[j]  = NCO_SUM_W'(time_q) + operands_q.offset[j];
    assign advanced[j+1] = NCO_SUM_W'(time_q) + operands_q.offset[j] + NCO_SUM_W'(kick_applied_q);
    if (j > 0) begin : g_take
      assign take[j] = candidate[j-1][NCO_SUM_W-1];
    end
  end

  // Instants taken, at most four because every gap is positive
  logic [2:0] count;

  always_comb begin
    count = '0;
    for (int j = 0; j < LANES; j++) begin
      if (take[j]) count = 3'(j + 1);
    end
  end

  // Next time, clamped to the history the lanes reach
  logic signed [ NCO_SUM_W-1:0] time_next;
  logic signed [NCO_TIME_W-1:0] time_d;

  assign time_next = advanced[count];
  assign time_d = time_next < NCO_SUM_W'(NCO_TIME_MIN) ? NCO_TIME_MIN : NCO_TIME_W'(time_next);

  // Switch state. The distance to B comes from registers, so only the choice by the
  // count sits behind the loop adders.
  bit_index_t distance;
  nco_set_t [LANES:0] set_after;
  logic done;
  logic tag_carry_q;

  assign distance = boundary_q - index_o;
  assign done = armed_q && operands_q.position != 3'd0 && count >= operands_q.position;

  always_comb begin
    for (int k = 0; k <= LANES; k++) begin
      bit_index_t left;
      left = distance - INDEX_W'(k);
      set_after[k] = '{kind: NCO_SET_ACTIVE, position: 3'd0};
      if (armed_q && operands_q.position != 3'd0 && k >= int'(operands_q.position)) begin
        set_after[k].kind = NCO_SET_OTHER;
      end else if (armed_q && left >= INDEX_W'(1) && left <= INDEX_W'(LANES)) begin
        set_after[k] = '{kind: NCO_SET_MIXED, position: left[2:0]};
      end
    end
  end

  nco_set_t set_next;

  always_comb begin
    set_next = word_valid_i ? set_after[count] : set_after[0];
    if (cancel_i) begin
      set_next = '{kind: NCO_SET_ACTIVE, position: 3'd0};
    end
  end

  assign switch_o = word_valid_i && done && !cancel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      boundary_q <= '0;
      tag_carry_q <= 1'b0;
    end else if (clear_i) begin
      armed_q <= 1'b0;
      boundary_q <= '0;
      tag_carry_q <= 1'b0;
    end else begin
      if (arm_i) begin
        armed_q <= 1'b1;
        boundary_q <= boundary_i;
      end else if (cancel_i || switch_o) begin
        armed_q <= 1'b0;
      end
      if (switch_o) begin
        tag_carry_q <= count == operands_q.position;
      end else if (word_valid_i && take[0]) begin
        tag_carry_q <= 1'b0;
      end
    end
  end

  assign armed_o = armed_q;

  // Accumulator, index and operands
  nco_operands_t operands_reset;

  assign operands_reset.position = 3'd0;
  assign operands_reset.clamped  = 1'b0;
  for (genvar j = 0; j < LANES; j++) begin : g_reset
    assign operands_reset.offset[j] = NCO_SUM_W'((j + 1) * NCO_PERIOD_MIN) - WORD_TIME;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      index_o <= '0;
      operands_q <= operands_reset;
    end else if (clear_i) begin
      time_q <= '0;
      index_o <= '0;
      operands_q <= operands_reset;
    end else begin
      operands_q <= operands_of(
          set_next, active_set, other_set, mixed, active_i.clamped || other_i.clamped
      );
      if (word_valid_i) begin
        time_q  <= time_d;
        index_o <= index_o + INDEX_W'(count);
      end
    end
  end

  assign time_o = time_q;

  // Lane results of the last word
  logic [LANES-1:0] lane_tag;

  always_comb begin
    lane_tag[0] = take[0] && tag_carry_q;
    for (int j = 1; j < LANES; j++) begin
      lane_tag[j] = take[j] && operands_q.position == 3'(j) && !cancel_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_o <= '0;
      lane_tag_o <= '0;
      clamp_o <= 1'b0;
    end else if (clear_i) begin
      lane_valid_o <= '0;
      lane_tag_o <= '0;
      clamp_o <= 1'b0;
    end else begin
      clamp_o <= word_valid_i && operands_q.clamped;
      if (word_valid_i) begin
        lane_valid_o <= take;
        lane_tag_o   <= lane_tag;
      end
    end
  end

  // Position and fraction only matter while the lane is valid
  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      lane_position_o[0] <= time_q[NCO_FRAC_W+:3];
      lane_mu_o[0] <= time_q[NCO_FRAC_W-1-:MU_W];
      for (int j = 1; j < LANES; j++) begin
        lane_position_o[j] <= candidate[j-1][NCO_FRAC_W+:3] + 3'd4;
        lane_mu_o[j] <= candidate[j-1][NCO_FRAC_W-1-:MU_W];
      end
    end
  end

  // Checks
  localparam logic signed [NCO_TIME_W-1:0] TIME_MAX = NCO_TIME_W'(28 << NCO_FRAC_W);

  logic signed [NCO_SUM_W-1:0] gap_first;
  logic [LANES-1:0] offsets_rise;

  assign gap_first = operands_q.offset[0] + WORD_TIME;
  for (genvar j = 0; j < LANES; j++) begin : g_rise
    if (j == 0) begin : g_first
      assign offsets_rise[j] = gap_first >= NCO_SUM_W'(NCO_GAP_MIN);
    end else begin : g_later
      assign offsets_rise[j] = operands_q.offset[j] - operands_q.offset[j-1] >=
          NCO_SUM_W'(NCO_GAP_MIN);
    end
  end

  // Limit behind the other period's upper half, and the top product bits
  logic unused;
  assign unused = ^{other_i.limit_upper, kick_product_q[PRODUCT_W-1:PRODUCT_W-2]};

  bit_index_t arm_distance;

  assign arm_distance = boundary_i - index_o;

  `SW_ASSERT(TimeInRange_A, time_q >= NCO_TIME_MIN && time_q < TIME_MAX)
  `SW_ASSERT(OffsetsRise_A, &offsets_rise)
  `SW_ASSERT(
      TakeOrdered_A,
      take == 4'b0000 || take == 4'b0001 || take == 4'b0011 || take == 4'b0111 || take == 4'b1111)
  `SW_ASSERT(NextFits_A, time_next < NCO_SUM_W'(TIME_MAX))
  `SW_ASSERT(ArmFarAhead_A,
             !arm_i || (arm_distance > INDEX_W'(2 * LANES) && !arm_distance[INDEX_W-1]))
  `SW_ASSERT(ArmedAhead_A, !armed_q || (distance != '0 && !distance[INDEX_W-1]))
  `SW_ASSERT(MixedAtBoundary_A,
             operands_q.position == 3'd0 || !armed_q || distance == INDEX_W'(operands_q.position))
  `SW_ASSERT(OneTag_A, $countones(lane_tag) <= 1)
  `SW_ASSERT(CarryOutsideMixed_A, !tag_carry_q || operands_q.position == 3'd0)
  `SW_ASSERT(PositionInWord_A, operands_q.position <= 3'(LANES))
  `SW_ASSERT(IndexFollowsCount_A, word_valid_i && !clear_i |=> index_o == $past(index_o)
                                  + INDEX_W'($countones(lane_valid_o)))
  `SW_ASSERT(KickLimited_A, kick_applied_q >= -KICK_SUM_W'(4 << NCO_FRAC_W))
  `SW_ASSERT_KNOWN(TimeKnown_A, time_q)
  `SW_ASSERT_KNOWN(LanesKnown_A, {lane_valid_o, lane_tag_o, clamp_o})

  // Gap behind the next instant, from a model of the last instant taken
  localparam logic signed [NCO_SUM_W-1:0] LAST_FLOOR = -NCO_SUM_W'(32 << NCO_FRAC_W);

`ifndef SYNTHESIS
  logic signed [NCO_SUM_W-1:0] last_q;
  logic signed [NCO_SUM_W-1:0] last_d;

  always_comb begin
    last_d = last_q - WORD_TIME;
    if (count == 3'd1) last_d = NCO_SUM_W'(time_q) - WORD_TIME;
    else if (count > 3'd1) last_d = candidate[count-2];
    if (last_d < LAST_FLOOR) last_d = LAST_FLOOR;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= LAST_FLOOR;
    end else if (clear_i) begin
      last_q <= LAST_FLOOR;
    end else if (word_valid_i) begin
      last_q <= last_d;
    end
  end

  `SW_ASSERT(GapBehind_A, NCO_SUM_W'(time_q) - last_q >= NCO_SUM_W'(NCO_GAP_MIN))
  `SW_ASSERT(LastBehind_A, last_q < 0)
`endif

endmodule
