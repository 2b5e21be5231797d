// Step and exact reciprocal pipeline of the NCO
//
// The step r = clamp(r_nom + (r_nom * freq >>> 24)) is formed in two stages, and the
// reciprocal q = floor(2^40 / r) follows from a 512-entry seed, one Newton step and a
// remainder check. Every stage is a plain register, so the output pair in clock t
// belongs to the inputs of clock t-6 and r and q always change together.

module sw_interp_step (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic        [  sw_pkg::NCO_W-1:0] nominal_i,
    input  logic signed [ sw_pkg::FREQ_W-1:0] freq_i,
    output logic        [  sw_pkg::NCO_W-1:0] step_o,
    output logic        [sw_pkg::RECIP_W-1:0] recip_o,
    output logic                              clamped_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int ProductW = NCO_W + FREQ_W;
  localparam int RawW = NCO_W + 2;
  localparam int SeedW = 13;
  localparam int NewtonW = 37;
  localparam int ErrorW = 24;
  localparam int EstimateW = 26;
  localparam int CheckW = 46;
  localparam int Stages = 5;
  localparam logic [RECIP_W-1:0] RecipAtMin = RECIP_W'(1 << 20);

  logic        [  Stages-1:0] valid_q;

  // Stage 1: frequency product
  logic signed [ProductW-1:0] product_q;
  logic        [   NCO_W-1:0] nominal_q;

  always_ff @(posedge clk_i) begin
    product_q <= $signed({1'b0, nominal_i}) * ProductW'(freq_i);
    nominal_q <= nominal_i;
  end

  // Stage 2: clamped step, normalization and seed
  logic signed [ RawW-1:0] raw;
  logic        [NCO_W-1:0] step;
  logic                    clamped;
  logic        [      1:0] shift;
  logic        [NCO_W-1:0] normalized;
  logic        [SeedW-1:0] seed;

  assign raw = $signed({2'b00, nominal_q}) + RawW'(product_q >>> NCO_W);

  always_comb begin
    clamped = 1'b1;
    if (raw < $signed({2'b00, NCO_STEP_MIN})) begin
      step = NCO_STEP_MIN;
    end else if (raw > $signed({2'b00, NCO_STEP_MAX})) begin
      step = NCO_STEP_MAX;
    end else begin
      step = raw[NCO_W-1:0];
      clamped = 1'b0;
    end

    // r is at least 2^20, so at most three leading zeros
    if (step[23]) shift = 2'd0;
    else if (step[22]) shift = 2'd1;
    else if (step[21]) shift = 2'd2;
    else shift = 2'd3;
    normalized = step << shift;
  end

  sw_interp_recip_rom u_rom (
      .index_i(normalized[22:14]),
      .seed_o (seed)
  );

  logic [NCO_W-1:0] step2_q;
  logic [NCO_W-1:0] normalized2_q;
  logic [      1:0] shift2_q;
  logic [SeedW-1:0] seed2_q;
  logic             clamped2_q;

  always_ff @(posedge clk_i) begin
    step2_q       <= step;
    normalized2_q <= normalized;
    shift2_q      <= shift;
    seed2_q       <= seed;
    clamped2_q    <= clamped;
  end

  // Stage 3: Newton product, error term by inversion
  logic [NewtonW-1:0] newton_product;
  logic [NCO_W-1:0] step3_q;
  logic [1:0] shift3_q;
  logic [SeedW-1:0] seed3_q;
  logic [ErrorW-1:0] error3_q;
  logic clamped3_q;

  assign newton_product = NewtonW'(normalized2_q) * NewtonW'(seed2_q);

  always_ff @(posedge clk_i) begin
    step3_q    <= step2_q;
    shift3_q   <= shift2_q;
    seed3_q    <= seed2_q;
    error3_q   <= ~newton_product[36:13];
    clamped3_q <= clamped2_q;
  end

  // Stage 4: refined reciprocal
  logic [SeedW+ErrorW-1:0] refined;
  logic [NCO_W-1:0] step4_q;
  logic [1:0] shift4_q;
  logic [EstimateW-1:0] estimate4_q;
  logic clamped4_q;

  assign refined = (SeedW + ErrorW)'(seed3_q) * (SeedW + ErrorW)'(error3_q);

  // The low product bits are below the Newton result's precision
  logic unused;
  assign unused = ^{newton_product[12:0], refined[36], refined[9:0]};

  always_ff @(posedge clk_i) begin
    step4_q     <= step3_q;
    shift4_q    <= shift3_q;
    estimate4_q <= refined[10+:EstimateW];
    clamped4_q  <= clamped3_q;
  end

  // Stage 5: quotient estimate times r
  logic [RECIP_W-1:0] quotient;
  logic [NCO_W-1:0] step5_q;
  logic [RECIP_W-1:0] quotient5_q;
  logic [CheckW-1:0] back5_q;
  logic clamped5_q;

  assign quotient = RECIP_W'(estimate4_q >> (4'd9 - {2'b00, shift4_q}));

  always_ff @(posedge clk_i) begin
    step5_q     <= step4_q;
    quotient5_q <= quotient;
    back5_q     <= CheckW'(quotient) * CheckW'(step4_q);
    clamped5_q  <= clamped4_q;
  end

  // Stage 6: remainder check, the estimate is q - 2 to q
  logic signed [ CheckW-1:0] remainder;
  logic        [RECIP_W-1:0] recip;

  assign remainder = $signed(CheckW'(64'd1 << 40)) - $signed(back5_q);

  always_comb begin
    if (remainder < $signed(CheckW'(step5_q))) begin
      recip = quotient5_q;
    end else if (remainder < $signed(CheckW'({step5_q, 1'b0}))) begin
      recip = quotient5_q + RECIP_W'(1);
    end else begin
      recip = quotient5_q + RECIP_W'(2);
    end
  end

  // Stage valid bits, so the reset pair stays until real data arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_o    <= NCO_STEP_MIN;
      recip_o   <= RecipAtMin;
      clamped_o <= 1'b0;
    end else if (clear_i) begin
      step_o    <= NCO_STEP_MIN;
      recip_o   <= RecipAtMin;
      clamped_o <= 1'b0;
    end else if (valid_q[Stages-1]) begin
      step_o    <= step5_q;
      recip_o   <= recip;
      clamped_o <= clamped5_q;
    end
  end

  // Checks
  `SW_ASSERT(StepInRange_A, step_o >= NCO_STEP_MIN && step_o <= NCO_STEP_MAX)
  `SW_ASSERT(RemainderInRange_A, !valid_q[Stages-1] || (remainder >= 0 && remainder < $signed
             (CheckW'(step5_q) * 3)))
  `SW_ASSERT_KNOWN(PairKnown_A, {step_o, recip_o, clamped_o})

endmodule
