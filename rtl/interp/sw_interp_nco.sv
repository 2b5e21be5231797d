// Phase accumulator of the interpolator
//
// Each valid sample word advances a 25-bit phase by r0 + 3r, where r0 is lane 0's step
// with the pending kick, and marks a bit in every lane whose sum passes a whole bit.
// The four sums come from precomputed offsets, so the phase loop is one adder deep. A
// frame-boundary switch steps the phase by half a bit after bit B-1 and rescales the
// residue to the pending pair at bit B, both inside the word in which they fall.

module sw_interp_nco (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         clear_i,
    input  logic                                                         word_valid_i,
    input  logic               [               1:0][  sw_pkg::NCO_W-1:0] step_i,
    input  logic               [               1:0][sw_pkg::RECIP_W-1:0] recip_i,
    input  logic               [               1:0]                      clamped_i,
    input  logic                                                         select_i,
    input  logic                                                         kick_valid_i,
    input  logic signed        [sw_pkg::KICK_W-1:0]                      kick_i,
    input  logic                                                         kick_clear_i,
    input  logic               [              15:0]                      scale_i,
    input  logic                                                         armed_i,
    input  sw_pkg::bit_index_t                                           boundary_i,
    input  logic                                                         step_forward_i,
    input  logic                                                         step_backward_i,
    output logic                                                         switch_o,
    output sw_pkg::bit_index_t                                           index_o,
    output logic signed        [   sw_pkg::NCO_W:0]                      phase_o,
    output logic               [ sw_pkg::LANES-1:0][                2:0] crossing_o,
    output logic               [ sw_pkg::LANES-1:0]                      bit_o,
    output logic               [ sw_pkg::LANES-1:0][   sw_pkg::MU_W-1:0] mu_o,
    output logic               [ sw_pkg::LANES-1:0]                      boundary_o,
    output logic                                                         clamp_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int PhaseW = NCO_W + 1;
  localparam int SumW = NCO_W + 4;
  localparam int OffsetW = NCO_W + 2;
  localparam int KickSumW = NCO_W + 1;
  localparam int ScaleW = 16;
  localparam int ProductW = NCO_W + RECIP_W;
  localparam logic signed [SumW-1:0] HalfBit = SumW'(1 << (NCO_W - 1));
  localparam logic [NCO_W-1:0] PhaseTop = '1;

  typedef enum logic [1:0] {
    FamilyPlain,
    FamilyStepped,
    FamilySwitched
  } family_e;

  // Pending kick
  logic signed [KickSumW-1:0] kick_q;
  logic signed [KickSumW-1:0] kick_d;
  logic signed [KickSumW+1:0] kick_sum;

  localparam logic signed [KickSumW+1:0] KickMax = (KickSumW + 2)'((1 << (KickSumW - 1)) - 1);
  localparam logic signed [KickSumW+1:0] KickMin = -(KickSumW + 2)'(1 << (KickSumW - 1));

  always_comb begin
    kick_sum = word_valid_i ? '0 : (KickSumW + 2)'(kick_q);
    if (kick_valid_i) begin
      kick_sum = kick_sum + (KickSumW + 2)'(kick_i);
    end
    if (kick_sum > KickMax) begin
      kick_d = KickSumW'(KickMax);
    end else if (kick_sum < KickMin) begin
      kick_d = KickSumW'(KickMin);
    end else begin
      kick_d = KickSumW'(kick_sum);
    end
    if (kick_clear_i) begin
      kick_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_q <= '0;
    end else if (clear_i) begin
      kick_q <= '0;
    end else begin
      kick_q <= kick_d;
    end
  end

  // Operands of both pipelines, one clock ahead of their use
  logic [1:0][RECIP_W-1:0] op_recip_q;
  logic [1:0] op_clamped_q;
  logic [1:0] op_lane0_clamped_q;
  logic [1:0][LANES-1:0][OffsetW-1:0] op_offset_q;
  logic [1:0][LANES-1:0][OffsetW-1:0] op_multiple_q;
  logic [1:0][LANES-1:0][OffsetW:0] op_top_q;

  for (genvar p = 0; p < 2; p++) begin : g_operand
    logic signed [OffsetW:0] lane0_raw;
    logic [NCO_W-1:0] lane0_step;
    logic lane0_clamped;

    assign lane0_raw = $signed({2'b00, step_i[p]}) + (OffsetW + 1)'(kick_d);

    always_comb begin
      lane0_clamped = 1'b1;
      if (lane0_raw < 0) begin
        lane0_step = '0;
      end else if (lane0_raw > $signed({3'b000, NCO_STEP_MAX})) begin
        lane0_step = NCO_STEP_MAX;
      end else begin
        lane0_step = lane0_raw[NCO_W-1:0];
        lane0_clamped = 1'b0;
      end
    end

    // Lane offsets and multiples of the step
    logic [LANES-1:0][OffsetW-1:0] offset_d;
    logic [LANES-1:0][OffsetW-1:0] multiple_d;
    logic [LANES-1:0][  OffsetW:0] top_d;
    logic [LANES-1:0][OffsetW-1:0] offset_reset;
    logic [LANES-1:0][OffsetW-1:0] multiple_reset;
    logic [LANES-1:0][  OffsetW:0] top_reset;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign multiple_d[lane] = ((lane & 1) != 0 ? OffsetW'(step_i[p]) : '0) +
          ((lane & 2) != 0 ? OffsetW'(step_i[p]) << 1 : '0);
      assign offset_d[lane] = OffsetW'(lane0_step) + multiple_d[lane];
      assign top_d[lane] = (OffsetW + 1)'(PhaseTop) + (OffsetW + 1)'(multiple_d[lane]);
      assign multiple_reset[lane] = OffsetW'(lane * NCO_STEP_MIN);
      assign offset_reset[lane] = OffsetW'((lane + 1) * NCO_STEP_MIN);
      assign top_reset[lane] = (OffsetW + 1)'(PhaseTop) + (OffsetW + 1)'(lane * NCO_STEP_MIN);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        op_recip_q[p] <= RECIP_W'(1 << 20);
        op_clamped_q[p] <= 1'b0;
        op_lane0_clamped_q[p] <= 1'b0;
        op_offset_q[p] <= offset_reset;
        op_multiple_q[p] <= multiple_reset;
        op_top_q[p] <= top_reset;
      end else if (clear_i) begin
        op_recip_q[p] <= RECIP_W'(1 << 20);
        op_clamped_q[p] <= 1'b0;
        op_lane0_clamped_q[p] <= 1'b0;
        op_offset_q[p] <= offset_reset;
        op_multiple_q[p] <= multiple_reset;
        op_top_q[p] <= top_reset;
      end else begin
        op_recip_q[p] <= recip_i[p];
        op_clamped_q[p] <= clamped_i[p];
        op_lane0_clamped_q[p] <= lane0_clamped;
        op_offset_q[p] <= offset_d;
        op_multiple_q[p] <= multiple_d;
        op_top_q[p] <= top_d;
      end
    end
  end

  // Active and pending operands
  logic [RECIP_W-1:0] recip_active;
  logic [RECIP_W-1:0] recip_pending;
  logic [LANES-1:0][OffsetW-1:0] offset_active;
  logic [LANES-1:0][OffsetW:0] top_active;
  logic [LANES-1:0][OffsetW-1:0] multiple_pending;

  assign recip_active = op_recip_q[select_i];
  assign recip_pending = op_recip_q[!select_i];
  assign offset_active = op_offset_q[select_i];
  assign top_active = op_top_q[select_i];
  assign multiple_pending = op_multiple_q[!select_i];

  // Plain sums, the only adders on the phase loop
  logic signed [PhaseW-1:0] phase_q;
  logic signed [LANES-1:0][SumW-1:0] plain;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_plain
    assign plain[lane] = SumW'(phase_q) + $signed({2'b00, offset_active[lane]});
  end

  function automatic logic [2:0] whole_bits(logic signed [SumW-1:0] sum);
    return sum[SumW-1] ? 3'd0 : sum[NCO_W+2:NCO_W];
  endfunction

  // Rescaled residues for every lane where bit B may fall. They are formed beside the
  // lane logic, so the switch path holds one multiply and not a chain of them.
  localparam int ScaledW = NCO_W / 2 + ScaleW;

  function automatic logic [NCO_W-1:0] rescale(logic [NCO_W/2-1:0] upper, logic [ScaleW-1:0] scale);
    logic [ScaledW-1:0] scaled;
    scaled = ScaledW'(upper) * ScaledW'(scale);
    return (scaled > ScaledW'(PhaseTop)) ? PhaseTop : scaled[NCO_W-1:0];
  endfunction

  logic [LANES-1:0][NCO_W-1:0] rescale_plain;
  logic [LANES-1:0][NCO_W-1:0] rescale_stepped;
  logic [LANES-1:1][NCO_W-1:0] rescale_top;
  bit_index_t to_boundary;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rescale
    assign rescale_plain[lane] = rescale(plain[lane][NCO_W-1:NCO_W/2], scale_i);
    // A half-bit step only flips bit 23 of the residue
    assign rescale_stepped[lane] = rescale(
        {!plain[lane][NCO_W-1], plain[lane][NCO_W-2:NCO_W/2]}, scale_i
    );
    if (lane > 0) begin : g_top
      assign rescale_top[lane] = rescale(top_active[lane][NCO_W-1:NCO_W/2], scale_i);
    end
  end

  assign to_boundary = boundary_i - index_o;

  // The lanes are resolved in three layers, each formed for all lanes in parallel: plain
  // sums, sums after the half-bit step at B-1 and sums after the switch at B. Only a few
  // control bits ripple across the lanes, and the distance to B comes from registers.
  logic signed [PhaseW-1:0] phase_d;
  logic [LANES-1:0] lane_bit;
  logic [LANES-1:0][NCO_W-1:0] lane_residue;
  logic [LANES-1:0][RECIP_W-1:0] lane_recip;
  logic [LANES-1:0] lane_boundary;
  logic [LANES-1:0][2:0] lane_crossing;
  logic [2:0] bit_count;
  logic switch_hit;

  bit_index_t to_step;
  logic step_near;
  logic switch_near;

  assign to_step = to_boundary - 1'b1;
  assign step_near = armed_i && (step_forward_i || step_backward_i) && to_step < INDEX_W'(LANES);
  assign switch_near = armed_i && to_boundary < INDEX_W'(LANES);

  // Plain layer and the lane of bit B-1
  logic [LANES-1:0][2:0] plain_bits;
  logic [LANES-1:0] plain_bit;
  logic [LANES-1:0][1:0] plain_before;
  logic [LANES-1:0] step_here;
  logic stepped;
  logic [1:0] step_lane;
  logic saturate;

  always_comb begin
    logic [2:0] count;
    count = '0;
    stepped = 1'b0;
    step_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      plain_bits[lane] = whole_bits(plain[lane]);
      plain_bit[lane] = plain_bits[lane] != (lane == 0 ? 3'd0 : plain_bits[lane-1]);
      plain_before[lane] = count[1:0];
      step_here[lane] = step_near && plain_bit[lane] && count[1:0] == to_step[1:0];
      if (step_here[lane]) begin
        stepped   = 1'b1;
        step_lane = 2'(lane);
      end
      count = count + 3'(plain_bit[lane]);
    end
    saturate = step_forward_i && plain[step_lane][NCO_W-1];
  end

  // Layer after the half-bit step, valid for the lanes after step_lane
  logic signed [LANES-1:0][SumW-1:0] step_sum;
  logic [LANES-1:0][2:0] step_bits;
  logic [LANES-1:0] step_bit;
  logic signed [SumW-1:0] step_offset;

  assign step_offset = (step_forward_i ? HalfBit : -HalfBit) -
      (SumW'(plain_bits[step_lane]) << NCO_W);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (saturate && lane > 0) begin
        step_sum[lane] = SumW'(top_active[2'(lane)-step_lane]);
      end else begin
        step_sum[lane] = plain[lane] + step_offset;
      end
      step_bits[lane] = whole_bits(step_sum[lane]);
      if (lane == 0 || 2'(lane - 1) == step_lane) begin
        step_bit[lane] = step_bits[lane] != 3'd0;
      end else begin
        step_bit[lane] = step_bits[lane] != step_bits[lane-1];
      end
    end
  end

  // Lanes before the switch and the lane of bit B, which is the first bit after B-1
  logic [LANES-1:0] after_step;
  logic [LANES-1:0] first_bit;
  logic [LANES-1:0] switch_here;
  logic [1:0] switch_lane;

  always_comb begin
    logic found;
    found = 1'b0;
    switch_hit = 1'b0;
    switch_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      after_step[lane] = stepped && 2'(lane) > step_lane && lane > 0;
      first_bit[lane]  = after_step[lane] ? step_bit[lane] : plain_bit[lane];
      if (stepped) begin
        switch_here[lane] = armed_i && after_step[lane] && step_bit[lane] && !found;
      end else begin
        switch_here[lane] = switch_near && plain_bit[lane] &&
            plain_before[lane] == to_boundary[1:0];
      end
      if (after_step[lane] && step_bit[lane]) begin
        found = 1'b1;
      end
      if (switch_here[lane]) begin
        switch_hit  = 1'b1;
        switch_lane = 2'(lane);
      end
    end
  end

  // Switch layer for every lane of B and every source of its residue. The source is the
  // plain sum, the stepped sum or, after a clamped forward step, the top value.
  typedef enum logic [1:0] {
    SourcePlain,
    SourceStepped,
    SourceTop
  } source_e;

  logic [LANES-2:0][2:0][NCO_W-1:0] rescale_source;
  logic signed [LANES-2:0][2:0][LANES-1:0][SumW-1:0] switch_sum;
  logic [LANES-2:0][2:0][LANES-1:0][2:0] switch_bits;
  source_e source;

  always_comb begin
    for (int at = 0; at < LANES - 1; at++) begin
      rescale_source[at][SourcePlain] = rescale_plain[at];
      rescale_source[at][SourceStepped] = rescale_stepped[at];
      rescale_source[at][SourceTop] = (at > 0) ? rescale_top[2'(at)-step_lane] : '0;
      for (int kind = 0; kind < 3; kind++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane > at) begin
            switch_sum[at][kind][lane] = $signed({4'b0000, rescale_source[at][kind]}) +
                $signed({2'b00, multiple_pending[lane-at]});
          end else begin
            switch_sum[at][kind][lane] = $signed({4'b0000, rescale_source[at][kind]});
          end
          switch_bits[at][kind][lane] = whole_bits(switch_sum[at][kind][lane]);
        end
      end
    end
  end

  always_comb begin
    if (!after_step[switch_lane]) source = SourcePlain;
    else if (saturate) source = SourceTop;
    else source = SourceStepped;
  end

  // Result of every lane
  always_comb begin
    logic signed [SumW-1:0] current;
    logic [2:0] previous_bits;
    logic [2:0] now_bits;

    bit_count = '0;
    current = plain[0];
    now_bits = '0;
    previous_bits = '0;
    phase_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (switch_hit && 2'(lane) > switch_lane && lane > 0) begin
        current = switch_sum[switch_lane][source][lane];
        now_bits = switch_bits[switch_lane][source][lane];
        previous_bits = (2'(lane - 1) == switch_lane) ? 3'd0 :
            switch_bits[switch_lane][source][lane-1];
        lane_bit[lane] = now_bits != previous_bits;
        lane_crossing[lane] = now_bits - previous_bits;
        lane_recip[lane] = recip_pending;
      end else begin
        current = after_step[lane] ? step_sum[lane] : plain[lane];
        lane_bit[lane] = first_bit[lane];
        if (after_step[lane]) begin
          lane_crossing[lane] = step_bits[lane] -
              ((2'(lane - 1) == step_lane) ? 3'd0 : step_bits[lane-1]);
        end else begin
          lane_crossing[lane] = plain_bits[lane] - (lane == 0 ? 3'd0 : plain_bits[lane-1]);
        end
        lane_recip[lane] = recip_active;
      end
      lane_residue[lane] = current[NCO_W-1:0];
      lane_boundary[lane] = switch_here[lane];
      bit_count = bit_count + 3'(lane_bit[lane]);
    end

    // Phase after lane 3
    if (switch_hit && switch_lane == 2'd3) begin
      if (!after_step[3]) phase_d = PhaseW'({1'b0, rescale_plain[3]});
      else if (saturate) phase_d = PhaseW'({1'b0, rescale_top[2'd3-step_lane]});
      else phase_d = PhaseW'({1'b0, rescale_stepped[3]});
    end else if (stepped && step_lane == 2'd3) begin
      if (saturate) begin
        phase_d = PhaseW'({1'b0, PhaseTop});
      end else begin
        phase_d = $signed({1'b0, plain[3][NCO_W-1:0]}) +
            PhaseW'(step_forward_i ? HalfBit : -HalfBit);
      end
    end else if (current[SumW-1]) begin
      phase_d = current[PhaseW-1:0];
    end else begin
      phase_d = PhaseW'({1'b0, current[NCO_W-1:0]});
    end
  end

  assign switch_o = word_valid_i && switch_hit;
  assign crossing_o = lane_crossing;
  assign phase_o = phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      index_o <= '0;
    end else if (clear_i) begin
      phase_q <= '0;
      index_o <= '0;
    end else if (word_valid_i) begin
      phase_q <= phase_d;
      index_o <= index_o + INDEX_W'(bit_count);
    end
  end

  // Bits of the last word, held until the next one
  logic [LANES-1:0] held_bit_q;
  logic [LANES-1:0][NCO_W-1:0] held_residue_q;
  logic [LANES-1:0][RECIP_W-1:0] held_recip_q;
  logic [LANES-1:0] held_boundary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_bit_q <= '0;
      held_residue_q <= '0;
      held_recip_q <= '0;
      held_boundary_q <= '0;
      clamp_o <= 1'b0;
    end else if (clear_i) begin
      held_bit_q <= '0;
      held_residue_q <= '0;
      held_recip_q <= '0;
      held_boundary_q <= '0;
      clamp_o <= 1'b0;
    end else begin
      clamp_o <= word_valid_i && (op_clamped_q[select_i] || op_lane0_clamped_q[select_i]);
      if (word_valid_i) begin
        held_bit_q <= lane_bit;
        held_residue_q <= lane_residue;
        held_recip_q <= lane_recip;
        held_boundary_q <= lane_boundary;
      end
    end
  end

  // Fraction of each bit, saturated one LSB below a sample
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mu
    logic [ProductW-1:0] product;
    logic [MU_W-1:0] mu;

    assign product = ProductW'(held_residue_q[lane]) * ProductW'(held_recip_q[lane]);
    assign mu = (|product[ProductW-1:30+MU_W]) ? '1 : product[30+:MU_W];

    // Bits below the fraction are dropped
    logic unused;
    assign unused = ^product[29:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mu_o[lane] <= '0;
        bit_o[lane] <= 1'b0;
        boundary_o[lane] <= 1'b0;
      end else if (clear_i) begin
        mu_o[lane] <= '0;
        bit_o[lane] <= 1'b0;
        boundary_o[lane] <= 1'b0;
      end else begin
        mu_o[lane] <= mu;
        bit_o[lane] <= held_bit_q[lane];
        boundary_o[lane] <= held_boundary_q[lane];
      end
    end
  end

  // Checks
  `SW_ASSERT(PhaseInRange_A, phase_q >= -PhaseW'(1 << (NCO_W - 1)))
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `SW_ASSERT(OneBitPerSample_A, !word_valid_i || lane_crossing[lane] <= 3'd1)
  end
  `SW_ASSERT(OneSwitchPerWord_A, $countones(lane_boundary) <= 1)
  `SW_ASSERT_KNOWN(PhaseKnown_A, phase_q)
  `SW_ASSERT_KNOWN(BitsKnown_A, {bit_o, boundary_o, clamp_o})

endmodule
