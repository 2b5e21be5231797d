// Period pipeline of the NCO
//
// T = T_nom - floor(T_nom * freq / 2^24) is formed and clamped in two stages, and a third
// registers the multiples of T and its halves that the operand logic adds up. Every
// stage is a plain register, so the multiples in clock c belong to the inputs of c-3.

module sw_interp_period (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                [ sw_pkg::NCO_W-1:0] nominal_i,
    input  logic signed         [sw_pkg::FREQ_W-1:0] freq_i,
    output logic                [ sw_pkg::NCO_W-1:0] period_o,
    output sw_pkg::nco_period_t                      multiples_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int PRODUCT_W = NCO_W + FREQ_W;
  localparam int RAW_W = NCO_W + 2;

  // Frequency product
  logic signed [PRODUCT_W-1:0] product_q;
  logic [NCO_W-1:0] nominal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      nominal_q <= '0;
    end else if (clear_i) begin
      product_q <= '0;
      nominal_q <= '0;
    end else begin
      product_q <= $signed({1'b0, nominal_i}) * PRODUCT_W'(freq_i);
      nominal_q <= nominal_i;
    end
  end

  // Corrected and clamped period
  logic signed [RAW_W-1:0] raw;
  logic [NCO_W-1:0] period_d;
  logic clamped_d;
  logic clamped_q;

  assign raw = $signed({2'b00, nominal_q}) - RAW_W'(product_q >>> 24);

  always_comb begin
    clamped_d = 1'b1;
    if (raw < $signed({2'b00, NCO_PERIOD_MIN})) begin
      period_d = NCO_PERIOD_MIN;
    end else if (raw > $signed({2'b00, NCO_PERIOD_MAX})) begin
      period_d = NCO_PERIOD_MAX;
    end else begin
      period_d  = raw[NCO_W-1:0];
      clamped_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_o  <= NCO_PERIOD_MIN;
      clamped_q <= 1'b0;
    end else if (clear_i) begin
      period_o  <= NCO_PERIOD_MIN;
      clamped_q <= 1'b0;
    end else begin
      period_o  <= period_d;
      clamped_q <= clamped_d;
    end
  end

  // Most negative kick that keeps the next instant NCO_GAP_MIN behind a gap, which is
  // taken as at most four samples
  function automatic logic signed [NCO_KICK_SUM_W-1:0] limit_behind(logic [NCO_W-1:0] gap);
    logic [NCO_W-1:0] bounded;
    bounded = gap < NCO_W'(4 << NCO_FRAC_W) ? gap : NCO_W'(4 << NCO_FRAC_W);
    return NCO_KICK_SUM_W'($signed({1'b0, NCO_GAP_MIN}) - $signed({1'b0, bounded}));
  endfunction

  // Multiples, halves and kick limits
  function automatic nco_period_t multiples_of(logic [NCO_W-1:0] period, logic clamped);
    nco_period_t result;
    logic [NCO_MULT_W-1:0] single;
    single = NCO_MULT_W'(period);
    result.clamped = clamped;
    result.half = period >> 1;
    result.multiple[0] = single;
    result.multiple[1] = single << 1;
    result.multiple[2] = single + (single << 1);
    result.multiple[3] = single << 2;
    result.limit_period = limit_behind(period);
    result.limit_upper = limit_behind(period - (period >> 1));
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiples_o <= multiples_of(NCO_PERIOD_MIN, 1'b0);
    end else if (clear_i) begin
      multiples_o <= multiples_of(NCO_PERIOD_MIN, 1'b0);
    end else begin
      multiples_o <= multiples_of(period_o, clamped_q);
    end
  end

  // Checks
  `SW_ASSERT(PeriodInRange_A, period_o >= NCO_PERIOD_MIN && period_o <= NCO_PERIOD_MAX)
  `SW_ASSERT(MultiplesMatch_A, multiples_o.multiple[3] == NCO_MULT_W'(multiples_o.multiple[0]) << 2)

endmodule
