// Phase accumulator of the interpolator
//
// Each valid sample word advances a 25-bit phase by r0 + 3r, where r0 is lane 0's step
// with the pending kick, and marks a bit in every lane whose sum passes a whole bit.
// The four sums come from precomputed offsets, so the phase loop is one adder deep. A
// frame-boundary switch steps the phase by half a bit after bit B-1 and rescales the
// residue to the pending pair at bit B, both inside the word in which they fall. The
// rescale is split into products of registered values, so the switch path holds no
// adder in front of a multiplier.

module sw_interp_nco #(
    parameter int SELECT_COPIES = 16
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         clear_i,
    input  logic                                                         word_valid_i,
    input  logic                                                         sample_valid_i,
    input  logic               [               1:0][  sw_pkg::NCO_W-1:0] step_i,
    input  logic               [               1:0][sw_pkg::RECIP_W-1:0] recip_i,
    input  logic               [               1:0]                      clamped_i,
    input  logic               [ SELECT_COPIES-1:0]                      select_i,
    input  logic                                                         kick_valid_i,
    input  logic signed        [sw_pkg::KICK_W-1:0]                      kick_i,
    input  logic                                                         kick_clear_i,
    input  logic               [ 2*sw_pkg::LANES:0][               15:0] scale_i,
    input  logic                                                         armed_i,
    input  logic                                                         cancel_i,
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

  // Pending kick
  logic signed [KickSumW-1:0] kick_q;
  logic signed [KickSumW-1:0] kick_d;
  logic signed [KickSumW+1:0] kick_sum;

  localparam logic signed [KickSumW+1:0] KickMax = (KickSumW + 2)'((1 << (KickSumW - 1)) - 1);
  localparam logic signed [KickSumW+1:0] KickMin = -(KickSumW + 2)'(1 << (KickSumW - 1));

  // The raw sample valid is used here because a clear also clears the kick and every
  // operand, and it keeps the kick off the heavily loaded word valid
  always_comb begin
    kick_sum = sample_valid_i ? '0 : (KickSumW + 2)'(kick_q);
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

  // Active and pending operands. Each group has its own copy of the select, because a
  // single flop would drive several hundred multiplexers.
  localparam int CopyRecipActive = 0;
  localparam int CopyRecipPending = 1;
  localparam int CopyOffset = 2;
  localparam int CopyTop = 6;
  localparam int CopyMultiple = 9;
  localparam int CopyTopPending = 12;
  localparam int CopyFlags = 15;

  logic [RECIP_W-1:0] recip_active;
  logic [RECIP_W-1:0] recip_pending;
  logic [LANES-1:0][OffsetW-1:0] offset_active;
  logic [LANES-1:0][OffsetW:0] top_active;
  logic [LANES-1:0][OffsetW-1:0] multiple_pending;
  logic [LANES-1:0][OffsetW:0] top_pending;
  logic clamped_active;

  assign recip_active = op_recip_q[select_i[CopyRecipActive]];
  assign recip_pending = op_recip_q[!select_i[CopyRecipPending]];
  assign clamped_active = op_clamped_q[select_i[CopyFlags]] ||
      op_lane0_clamped_q[select_i[CopyFlags]];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    assign offset_active[lane] = op_offset_q[select_i[CopyOffset+lane]][lane];
    if (lane == 0) begin : g_first
      assign top_active[lane] = '0;
      assign multiple_pending[lane] = '0;
      assign top_pending[lane] = '0;
    end else begin : g_later
      assign top_active[lane] = op_top_q[select_i[CopyTop+lane-1]][lane];
      assign multiple_pending[lane] = op_multiple_q[!select_i[CopyMultiple+lane-1]][lane];
      assign top_pending[lane] = op_top_q[!select_i[CopyTopPending+lane-1]][lane];
    end
  end

  // Plain sums, the only adders on the phase loop
  logic signed [PhaseW-1:0] phase_q;
  logic signed [LANES-1:0][SumW-1:0] plain;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_plain
    assign plain[lane] = SumW'(phase_q) + $signed({2'b00, offset_active[lane]});
  end

  function automatic logic [2:0] whole_bits(logic signed [SumW-1:0] sum);
    return sum[SumW-1] ? 3'd0 : sum[NCO_W+2:NCO_W];
  endfunction

  // Scaled parts of the residues. The upper half of a plain residue is the upper half of
  // the phase plus that of the offset plus the carry out of the lower halves, minus the
  // whole bits, so its product with the scale comes from registered operands alone.
  localparam int HalfW = NCO_W / 2;
  localparam int ScalePhase = 0;
  localparam int ScaleOffset = 1;
  localparam int ScaleTop = LANES + 1;
  localparam int ScaleTerms = 2 * LANES;
  localparam int ScaledW = 32;

  logic signed [PhaseW-HalfW-1:0] phase_upper;
  logic signed [ScaleW:0] scale_signed;
  logic signed [ScaledW-1:0] phase_scaled;
  logic [LANES-1:0][ScaledW-1:0] offset_scaled;
  logic [LANES-1:0][ScaledW-1:0] top_scaled;
  logic [LANES-1:0] low_carry;

  assign phase_upper  = phase_q[PhaseW-1:HalfW];
  assign scale_signed = {1'b0, scale_i[ScalePhase]};
  assign phase_scaled = phase_upper * scale_signed;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_scaled
    assign offset_scaled[lane] = ScaledW'(offset_active[lane][OffsetW-1:HalfW]) *
        ScaledW'(scale_i[ScaleOffset+lane]);
    assign low_carry[lane] = plain[lane][HalfW] ^ phase_q[HalfW] ^ offset_active[lane][HalfW];
    if (lane == 0) begin : g_first
      assign top_scaled[lane] = '0;
    end else begin : g_later
      assign top_scaled[lane] = ScaledW'(top_active[lane][NCO_W-1:HalfW]) *
          ScaledW'(scale_i[ScaleTop+lane-1]);
    end
  end

  bit_index_t to_boundary;

  assign to_boundary = boundary_i - index_o;

  // The lanes are resolved in three layers, each formed for all lanes in parallel: plain
  // sums, sums after the half-bit step at B-1 and sums after the switch at B. Only a few
  // control bits ripple across the lanes, and the distance to B comes from registers.
  logic signed [PhaseW-1:0] phase_d;
  logic [LANES-1:0] lane_bit;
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

  // Each lane passes at most one bit, so the bits before a lane are the whole bits of
  // the lane before it and no count has to ripple across the word.
  always_comb begin
    stepped   = 1'b0;
    step_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      plain_bits[lane] = whole_bits(plain[lane]);
      plain_before[lane] = (lane == 0) ? 2'd0 : plain_bits[lane-1][1:0];
      plain_bit[lane] = plain_bits[lane] != (lane == 0 ? 3'd0 : plain_bits[lane-1]);
      step_here[lane] = step_near && plain_bit[lane] && plain_before[lane] == to_step[1:0];
      if (step_here[lane]) begin
        stepped   = 1'b1;
        step_lane = 2'(lane);
      end
    end
    saturate = step_forward_i && plain[step_lane][NCO_W-1];
  end

  // Layer after the half-bit step, valid for the lanes after step_lane. The step and the
  // whole bits of B-1 only touch bits 23 and up, so a 5-bit adder is enough.
  localparam int StepLowW = NCO_W - 1;

  logic [LANES-1:0][SumW-StepLowW-1:0] stepped_upper;
  logic [LANES-1:0][2:0] step_bits;
  logic [LANES-1:0] step_bit;
  logic [SumW-StepLowW-1:0] step_upper;
  logic signed [SumW-1:0] step_last;

  assign step_upper = (step_forward_i ? 5'd1 : -5'd1) - {1'b0, plain_bits[step_lane], 1'b0};

  // After a clamped forward step only the whole bits of the top values are chosen here,
  // which keeps the saturate flag off the wide sums
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stepped_upper[lane] = plain[lane][SumW-1:StepLowW] + step_upper;
      if (saturate && lane > 0) begin
        step_bits[lane] = top_active[2'(lane)-step_lane][NCO_W+2:NCO_W];
      end else begin
        step_bits[lane] = stepped_upper[lane][SumW-StepLowW-1] ? 3'd0 :
            stepped_upper[lane][SumW-StepLowW-2:1];
      end
      if (lane == 0 || 2'(lane - 1) == step_lane) begin
        step_bit[lane] = step_bits[lane] != 3'd0;
      end else begin
        step_bit[lane] = step_bits[lane] != step_bits[lane-1];
      end
    end
  end

  assign step_last = saturate ? SumW'(top_active[2'd3-step_lane]) :
      {stepped_upper[3], plain[3][StepLowW-1:0]};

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

  // Residue of B, from the plain sum, the stepped sum or, after a clamped forward step,
  // the top value
  typedef enum logic [1:0] {
    SourcePlain,
    SourceStepped,
    SourceTop
  } source_e;

  source_e source;

  always_comb begin
    if (!after_step[switch_lane]) source = SourcePlain;
    else if (saturate) source = SourceTop;
    else source = SourceStepped;
  end

  // Rescaled residue of B and the sums of the lanes after it
  logic signed [ScaledW-1:0] term_phase;
  logic signed [ScaledW-1:0] term_offset;
  logic signed [ScaledW-1:0] term_carry;
  logic signed [ScaledW-1:0] term_whole;
  logic signed [ScaledW-1:0] term_half;
  logic [LANES-1:0][OffsetW-1:0] term_multiple;
  logic [LANES-1:0][OffsetW:0] switch_top;
  logic [ScaledW-1:0] scale_wide;

  assign scale_wide = ScaledW'(scale_i[ScaleTerms]);

  always_comb begin
    term_phase  = '0;
    term_offset = top_scaled[switch_lane-step_lane];
    term_carry  = '0;
    term_whole  = '0;
    term_half   = '0;
    if (source != SourceTop) begin
      term_phase  = phase_scaled;
      term_offset = offset_scaled[switch_lane];
      term_carry  = low_carry[switch_lane] ? scale_wide : '0;
      case (plain_bits[switch_lane])
        3'd1: term_whole = scale_wide << HalfW;
        3'd2: term_whole = scale_wide << (HalfW + 1);
        3'd3: term_whole = (scale_wide << HalfW) + (scale_wide << (HalfW + 1));
        3'd4: term_whole = scale_wide << (HalfW + 2);
        default: term_whole = '0;
      endcase
    end
    if (source == SourceStepped) begin
      term_half = plain[switch_lane][NCO_W-1] ? -(scale_wide << (HalfW - 1)) :
          (scale_wide << (HalfW - 1));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      term_multiple[lane] = multiple_pending[2'(lane)-switch_lane];
      switch_top[lane] = top_pending[2'(lane)-switch_lane];
    end
  end

  logic signed [ScaledW-1:0] scaled_raw;
  logic scaled_saturated;
  logic [NCO_W-1:0] rescaled;
  logic signed [LANES-1:0][ScaledW-1:0] switch_raw;
  logic signed [LANES-1:0][SumW-1:0] switch_sum;
  logic [LANES-1:0][2:0] switch_bits;

  assign scaled_raw = term_phase + term_offset + term_carry - term_whole + term_half;
  assign scaled_saturated = scaled_raw > ScaledW'(PhaseTop);
  assign rescaled = scaled_saturated ? PhaseTop : scaled_raw[NCO_W-1:0];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_switch
    assign switch_raw[lane] = term_phase + term_offset + term_carry - term_whole + term_half +
        ScaledW'(term_multiple[lane]);
    assign switch_sum[lane] = scaled_saturated ? SumW'(switch_top[lane]) : switch_raw[lane][SumW-1:0];
    assign switch_bits[lane] = scaled_saturated ? switch_top[lane][NCO_W+2:NCO_W] :
        switch_raw[lane][NCO_W+2:NCO_W];
  end

  // Result of every lane. The residue of a lane is not chosen here but in the next clock,
  // from held candidates and a kind, so the late switch decision drives a few flags
  // instead of multiplexers across every residue and reciprocal bit.
  typedef enum logic [1:0] {
    KindPlain,
    KindStepped,
    KindTop,
    KindSwitched
  } kind_e;

  kind_e [LANES-1:0] lane_kind;
  logic [LANES-1:0][NCO_W-1:0] lane_top;
  logic signed [SumW-1:0] last_sum;

  always_comb begin
    logic [2:0] previous_bits;
    logic [2:0] now_bits;

    bit_count = '0;
    previous_bits = '0;
    now_bits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_top[lane] = top_active[2'(lane)-step_lane][NCO_W-1:0];
      if (switch_hit && 2'(lane) > switch_lane && lane > 0) begin
        now_bits = switch_bits[lane];
        previous_bits = (2'(lane - 1) == switch_lane) ? 3'd0 : switch_bits[lane-1];
        lane_bit[lane] = now_bits != previous_bits;
        lane_crossing[lane] = now_bits - previous_bits;
        lane_kind[lane] = KindSwitched;
      end else begin
        lane_bit[lane] = first_bit[lane];
        if (after_step[lane]) begin
          lane_crossing[lane] = step_bits[lane] -
              ((2'(lane - 1) == step_lane) ? 3'd0 : step_bits[lane-1]);
          lane_kind[lane] = saturate ? KindTop : KindStepped;
        end else begin
          lane_crossing[lane] = plain_bits[lane] - (lane == 0 ? 3'd0 : plain_bits[lane-1]);
          lane_kind[lane] = KindPlain;
        end
      end
      lane_boundary[lane] = switch_here[lane];
      bit_count = bit_count + 3'(lane_bit[lane]);
    end

    // Phase after lane 3
    if (switch_hit && switch_lane != 2'd3) begin
      last_sum = switch_sum[3];
    end else if (after_step[3]) begin
      last_sum = step_last;
    end else begin
      last_sum = plain[3];
    end

    if (switch_hit && switch_lane == 2'd3) begin
      phase_d = PhaseW'({1'b0, rescaled});
    end else if (stepped && step_lane == 2'd3) begin
      if (saturate) begin
        phase_d = PhaseW'({1'b0, PhaseTop});
      end else begin
        phase_d = $signed({1'b0, plain[3][NCO_W-1:0]}) +
            PhaseW'(step_forward_i ? HalfBit : -HalfBit);
      end
    end else if (last_sum[SumW-1]) begin
      phase_d = last_sum[PhaseW-1:0];
    end else begin
      phase_d = PhaseW'({1'b0, last_sum[NCO_W-1:0]});
    end
  end

  // Index after the word, chosen from precomputed sums
  bit_index_t [LANES:0] index_next;

  for (genvar count = 0; count <= LANES; count++) begin : g_index
    assign index_next[count] = index_o + INDEX_W'(count);
  end

  // A load or switch command in this clock cancels the armed switch. The lanes are
  // resolved with the registered armed flag and the plain results are chosen at the end,
  // so the command ports stay off the lane logic.
  logic signed [PhaseW-1:0] phase_plain;
  logic [LANES-1:0] result_bit;
  logic [LANES-1:0] result_boundary;
  kind_e [LANES-1:0] result_kind;
  logic [LANES-1:0][2:0] result_crossing;
  logic [2:0] result_count;
  logic signed [PhaseW-1:0] result_phase;

  assign phase_plain = plain[3][SumW-1] ? plain[3][PhaseW-1:0] :
      PhaseW'({1'b0, plain[3][NCO_W-1:0]});

  always_comb begin
    result_bit = lane_bit;
    result_boundary = lane_boundary;
    result_kind = lane_kind;
    result_crossing = lane_crossing;
    result_count = bit_count;
    result_phase = phase_d;
    if (cancel_i) begin
      result_bit = plain_bit;
      result_boundary = '0;
      result_count = plain_bits[3];
      result_phase = phase_plain;
      for (int lane = 0; lane < LANES; lane++) begin
        result_kind[lane] = KindPlain;
        result_crossing[lane] = plain_bits[lane] - (lane == 0 ? 3'd0 : plain_bits[lane-1]);
      end
    end
  end

  assign switch_o = word_valid_i && switch_hit && !cancel_i;
  assign crossing_o = result_crossing;
  assign phase_o = phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      index_o <= '0;
    end else if (clear_i) begin
      phase_q <= '0;
      index_o <= '0;
    end else if (word_valid_i) begin
      phase_q <= result_phase;
      index_o <= index_next[result_count];
    end
  end

  // Bits of the last word, held until the next one
  logic [LANES-1:0] held_bit_q;
  logic [LANES-1:0] held_boundary_q;
  logic [LANES-1:0] held_stepped_q;
  logic [LANES-1:0] held_top_q;
  logic [LANES-1:0] held_switched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_bit_q <= '0;
      held_boundary_q <= '0;
      held_stepped_q <= '0;
      held_top_q <= '0;
      held_switched_q <= '0;
      clamp_o <= 1'b0;
    end else if (clear_i) begin
      held_bit_q <= '0;
      held_boundary_q <= '0;
      held_stepped_q <= '0;
      held_top_q <= '0;
      held_switched_q <= '0;
      clamp_o <= 1'b0;
    end else begin
      clamp_o <= word_valid_i && clamped_active;
      if (word_valid_i) begin
        held_bit_q <= result_bit;
        held_boundary_q <= result_boundary;
        for (int lane = 0; lane < LANES; lane++) begin
          held_stepped_q[lane]  <= result_kind[lane] == KindStepped;
          held_top_q[lane]      <= result_kind[lane] == KindTop;
          held_switched_q[lane] <= result_kind[lane] == KindSwitched;
        end
      end
    end
  end

  // Residue candidates and both reciprocals. They only matter while the held bit is set,
  // so they take neither reset nor clear, and they load on the raw sample valid to keep
  // their enables off the word valid.
  logic [LANES-1:0][NCO_W-1:0] held_plain_q;
  logic [LANES-1:0][NCO_W-1:0] held_top_residue_q;
  logic [LANES-1:0][NCO_W-1:0] held_switch_residue_q;
  logic [RECIP_W-1:0] held_recip_active_q;
  logic [RECIP_W-1:0] held_recip_pending_q;

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      for (int lane = 0; lane < LANES; lane++) begin
        held_plain_q[lane] <= plain[lane][NCO_W-1:0];
        held_top_residue_q[lane] <= lane_top[lane];
        held_switch_residue_q[lane] <= switch_sum[lane][NCO_W-1:0];
      end
      held_recip_active_q  <= recip_active;
      held_recip_pending_q <= recip_pending;
    end
  end

  // Fraction of each bit, saturated one LSB below a sample
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mu
    logic [NCO_W-1:0] residue;
    logic [RECIP_W-1:0] recip;
    logic [ProductW-1:0] product;
    logic [MU_W-1:0] mu;

    always_comb begin
      residue = held_plain_q[lane];
      if (held_switched_q[lane]) begin
        residue = held_switch_residue_q[lane];
      end else if (held_top_q[lane]) begin
        residue = held_top_residue_q[lane];
      end else if (held_stepped_q[lane]) begin
        residue[NCO_W-1] = !held_plain_q[lane][NCO_W-1];
      end
    end

    assign recip = held_switched_q[lane] ? held_recip_pending_q : held_recip_active_q;
    assign product = ProductW'(residue) * ProductW'(recip);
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
    `SW_ASSERT(OneBitPerSample_A, !word_valid_i || result_crossing[lane] <= 3'd1)
  end
  `SW_ASSERT(OneSwitchPerWord_A, $countones(result_boundary) <= 1)
  `SW_ASSERT(SelectCopiesAgree_A, select_i == '0 || select_i == '1)
  for (genvar copy = 1; copy <= 2 * LANES; copy++) begin : g_scale_check
    `SW_ASSERT(ScaleCopiesAgree_A, scale_i[copy] == scale_i[0])
  end
  `SW_ASSERT_KNOWN(PhaseKnown_A, phase_q)
  `SW_ASSERT_KNOWN(BitsKnown_A, {bit_o, boundary_o, clamp_o})

endmodule
