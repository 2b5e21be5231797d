// Four-wide 15-tap FIR at the decimated rate.
// Each valid input word is multiplied against the coefficients in one clock (60 products),
// the 15 products of a lane are summed in the next clock, and the sum is rounded and
// clamped into the output register. The 14-sample history advances only on valid words
// and clear_i zeroes it. Every output that reaches back into the zeroed history is sent
// with its fresh flag set, so exactly the first 14 outputs after a clear are fresh.

`include "sw_assert.svh"

module sw_fe_fir
  import sw_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic                                    in_valid_i,
    input  sample_t      [   LANES-1:0]             in_sample_i,
    input  logic signed  [FIR_TAPS-1:0][COEF_W-1:0] coef_i,
    output sample_word_t                            out_o
);

  localparam int HISTORY_LEN = FIR_TAPS - 1;
  localparam int WINDOW_LEN = HISTORY_LEN + LANES;
  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 4;
  localparam int FIR_SHIFT = 8;
  localparam int FRESH_WORDS = (HISTORY_LEN + LANES - 1) / LANES;
  localparam int FRESH_COUNT_W = $clog2(FRESH_WORDS + 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  sample_t      [  HISTORY_LEN-1:0]               history_q;
  sample_t      [   WINDOW_LEN-1:0]               window;
  logic                                           product_valid_q;
  product_t     [        LANES-1:0][FIR_TAPS-1:0] product_q;
  logic                                           sum_valid_q;
  sum_t         [        LANES-1:0]               sum_q;
  sum_t         [        LANES-1:0]               sum_d;
  sample_t      [        LANES-1:0]               rounded;
  sample_word_t                                   out_q;
  logic         [FRESH_COUNT_W-1:0]               count_q;
  lane_mask_t                                     fresh;
  lane_mask_t                                     product_fresh_q;
  lane_mask_t                                     sum_fresh_q;

  // Window of the 14 older samples and the new word, oldest first
  assign window = {in_sample_i, history_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (clear_i) begin
      history_q <= '0;
    end else if (in_valid_i) begin
      history_q <= window[WINDOW_LEN-1:LANES];
    end
  end

  // Words since the clear, up to the first one clear of the zero history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (in_valid_i && count_q != FRESH_COUNT_W'(FRESH_WORDS)) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fresh[lane] = (int'(count_q) * LANES + lane) < HISTORY_LEN;
    end
  end

  // Products, lane l tap k takes the sample k places older than lane l
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_fresh_q <= '0;
      product_q <= '0;
    end else begin
      product_valid_q <= in_valid_i & ~clear_i;
      product_fresh_q <= fresh;
      if (in_valid_i) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            product_q[lane][tap] <= PRODUCT_W'($signed(window[HISTORY_LEN+lane-tap])) *
                PRODUCT_W'($signed(coef_i[tap]));
          end
        end
      end
    end
  end

  // Lane sums, written as one chain so that synthesis builds a single carry-save tree per lane
  always_comb begin
    sum_d = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        sum_d[lane] = sum_d[lane] + SUM_W'(product_q[lane][tap]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_fresh_q <= '0;
      sum_q <= '0;
    end else begin
      sum_valid_q <= product_valid_q & ~clear_i;
      sum_fresh_q <= product_fresh_q;
      if (product_valid_q) begin
        sum_q <= sum_d;
      end
    end
  end

  // Rounding and clamp
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sw_fe_round_sat #(
        .IN_W (SUM_W),
        .SHIFT(FIR_SHIFT)
    ) u_round_sat (
        .value_i (sum_q[lane]),
        .sample_o(rounded[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (clear_i || !sum_valid_q) begin
      out_q <= '0;
    end else begin
      out_q.valid  <= 1'b1;
      out_q.sample <= rounded;
      out_q.fresh  <= sum_fresh_q;
    end
  end

  assign out_o = out_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    logic signed [SUM_W:0] biased;
    logic signed [SUM_W:0] unclamped;
    assign biased = (SUM_W + 1)'(sum_q[lane]) + (SUM_W + 1)'(1 <<< (FIR_SHIFT - 1));
    assign unclamped = biased >>> FIR_SHIFT;
    `SW_ASSERT(FirClampHigh_A, !sum_valid_q || unclamped < 511 || rounded[lane] == 10'sd511)
    `SW_ASSERT(FirClampLow_A, !sum_valid_q || unclamped > -512 || rounded[lane] == -10'sd512)
    `SW_ASSERT(FirInRange_A,
               !sum_valid_q || unclamped > 511 || unclamped < -512 ||
               rounded[lane] == sample_t'(unclamped))
  end
`endif

  `SW_ASSERT_KNOWN(OutValidKnown_A, out_o.valid)
  `SW_ASSERT_KNOWN(OutSampleKnown_A, out_o.sample)
  `SW_ASSERT(ZeroWhenIdle_A, out_o.valid || (out_o.sample == '0 && out_o.fresh == '0))
  `SW_ASSERT(CountRange_A, count_q <= FRESH_COUNT_W'(FRESH_WORDS))

endmodule
