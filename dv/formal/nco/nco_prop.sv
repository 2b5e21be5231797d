// Time accumulator range, instant count and the gap behind the next instant

module nco_prop
  import sw_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     word_valid_i,
    input logic        [ NCO_W-1:0] period0_i,
    input logic        [ NCO_W-1:0] period1_i,
    input logic        [       1:0] clamped_i,
    input logic                     phase_old_i,
    input logic                     phase_new_i,
    input logic                     kick_valid_i,
    input logic signed [KICK_W-1:0] kick_i,
    input logic                     kick_clear_i,
    input logic                     arm_i,
    input bit_index_t               boundary_i,
    input logic                     cancel_i
);

  localparam logic signed [NCO_SUM_W-1:0] WORD_TIME = NCO_SUM_W'(4 << NCO_FRAC_W);
  localparam logic signed [NCO_SUM_W-1:0] LAST_FLOOR = -NCO_SUM_W'(32 << NCO_FRAC_W);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Periods as the pipelines deliver them, in any order of values in the clamp range
  function automatic logic signed [NCO_KICK_SUM_W-1:0] limit_behind(logic [NCO_W-1:0] gap);
    logic [NCO_W-1:0] bounded;
    bounded = gap < NCO_W'(4 << NCO_FRAC_W) ? gap : NCO_W'(4 << NCO_FRAC_W);
    return NCO_KICK_SUM_W'($signed({1'b0, NCO_GAP_MIN}) - $signed({1'b0, bounded}));
  endfunction

  function automatic nco_period_t multiples_of(logic [NCO_W-1:0] period, logic clamped);
    nco_period_t result;
    logic [NCO_MULT_W-1:0] single;
    single = NCO_MULT_W'(period);
    result.clamped = clamped;
    result.half = period >> 1;
    result.limit_period = limit_behind(period);
    result.limit_upper = limit_behind(period - (period >> 1));
    result.multiple[0] = single;
    result.multiple[1] = single << 1;
    result.multiple[2] = single + (single << 1);
    result.multiple[3] = single << 2;
    return result;
  endfunction

  logic role_q;
  logic switch_hit;
  logic armed;
  bit_index_t index;
  nco_period_t [1:0] multiples;

  assign multiples[0] = multiples_of(period0_i, clamped_i[0]);
  assign multiples[1] = multiples_of(period1_i, clamped_i[1]);

  // The request is taken only while no switch is armed, and never with a command
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (period0_i >= NCO_PERIOD_MIN && period0_i <= NCO_PERIOD_MAX);
    assume (period1_i >= NCO_PERIOD_MIN && period1_i <= NCO_PERIOD_MAX);
    assume (!arm_i || (!armed && !cancel_i && !clear_i));
    assume (!clear_i || (!word_valid_i && !kick_valid_i && !cancel_i));
    assume (!kick_clear_i || cancel_i);
    // Kicks in steps of 1/64 bit keep the kick product small for the solver
    assume (kick_i[17:0] == '0);
`ifdef NCO_GAP
    // Periods in steps of 1/128 sample for the bounded gap check
    assume (period0_i[11:0] == '0 && period1_i[11:0] == '0);
`endif
    assume (!arm_i || (boundary_i - index > 16'd8 && boundary_i - index < 16'h8000));
  end

  logic signed [NCO_TIME_W-1:0] time_now;
  logic [LANES-1:0] lane_valid;
  logic signed [LANES-1:0][2:0] lane_position;
  logic [LANES-1:0][MU_W-1:0] lane_mu;
  logic [LANES-1:0] lane_tag;
  logic clamp;

  sw_interp_nco u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .word_valid_i   (word_valid_i),
      .active_i       (multiples[role_q]),
      .other_i        (multiples[!role_q]),
      .phase_old_i    (phase_old_i),
      .phase_new_i    (phase_new_i),
      .kick_valid_i   (kick_valid_i),
      .kick_i         (kick_i),
      .kick_clear_i   (kick_clear_i),
      .arm_i          (arm_i),
      .boundary_i     (boundary_i),
      .cancel_i       (cancel_i),
      .switch_o       (switch_hit),
      .armed_o        (armed),
      .index_o        (index),
      .time_o         (time_now),
      .lane_valid_o   (lane_valid),
      .lane_position_o(lane_position),
      .lane_mu_o      (lane_mu),
      .lane_tag_o     (lane_tag),
      .clamp_o        (clamp)
  );

  // Role of the pipelines, the index before the last word and the last instant taken,
  // rebuilt from the lane outputs
  logic word_q;
  bit_index_t index_before_q;
  logic signed [NCO_SUM_W-1:0] last_q;
  logic signed [NCO_SUM_W-1:0] last_lane;
  logic [2:0] taken;

  always_comb begin
    taken = '0;
    last_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane]) begin
        taken = 3'(lane + 1);
        last_lane = (NCO_SUM_W'($signed(lane_position[lane])) <<< NCO_FRAC_W) +
            (NCO_SUM_W'(lane_mu[lane]) <<< (NCO_FRAC_W - MU_W)) - WORD_TIME;
      end
    end
  end

  // Last instant relative to the start of the word after the last one processed
  logic signed [NCO_SUM_W-1:0] last_now;
  logic signed [NCO_SUM_W-1:0] last_aged;

  assign last_aged = last_q - WORD_TIME < LAST_FLOOR ? LAST_FLOOR : last_q - WORD_TIME;
  assign last_now  = !word_q ? last_q : taken != 3'd0 ? last_lane : last_aged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q <= 1'b0;
      word_q <= 1'b0;
      index_before_q <= '0;
      last_q <= LAST_FLOOR;
    end else if (clear_i) begin
      role_q <= 1'b0;
      word_q <= 1'b0;
      index_before_q <= '0;
      last_q <= LAST_FLOOR;
    end else begin
      if (switch_hit) role_q <= !role_q;
      word_q <= word_valid_i;
      if (word_valid_i) begin
        index_before_q <= index;
      end
      last_q <= last_now;
    end
  end

  // The lanes of a word are visible one clock after it, so the gap is checked against
  // the last instant rebuilt from them. Their fraction is truncated to mu, which can only
  // make the gap look larger by less than 1/1024 sample.
  logic signed [NCO_SUM_W-1:0] gap_behind;

  assign gap_behind = NCO_SUM_W'(time_now) - last_now;

  always_comb begin
    if (rst_ni && started_q) begin
      assert (time_now >= NCO_TIME_MIN);
      assert (time_now < NCO_TIME_W'(28 << NCO_FRAC_W));
      assert (lane_valid == 4'b0000 || lane_valid == 4'b0001 || lane_valid == 4'b0011 ||
              lane_valid == 4'b0111 || lane_valid == 4'b1111);
      assert (!word_q || index - index_before_q == 16'($countones(lane_valid)));
`ifdef NCO_GAP
      assert (gap_behind >= NCO_SUM_W'(NCO_GAP_MIN));
      assert (last_now < 0);
      assert (last_q >= LAST_FLOOR && last_q < 0);
`endif
      for (int lane = 0; lane < LANES; lane++) begin
        assert (!lane_valid[lane] || $signed(lane_position[lane]) >= -3);
      end
      assert ($countones(lane_tag) <= 1);
      assert (!u_nco.tag_carry_q || u_nco.operands_q.position == 3'd0);
      assert (u_nco.operands_q.position <= 3'd4);
      assert (u_nco.operands_q.position == 3'd0 ||
              (u_nco.armed_q && u_nco.distance == 16'(u_nco.operands_q.position)));
      assert (!u_nco.armed_q || (u_nco.distance != '0 && !u_nco.distance[15]));
    end
  end

endmodule
