// Front end: offset and gain per lane, decimation by averaging, and the 15-tap FIR.
// The working copies of the mode fields sit here. A restart (load_active, switch_now or
// the soft reset) loads every field and empties the pipeline, while fe_switch_i swaps gain
// and offset at once and sends a marker down the pipeline with the next valid ADC word,
// so that the FIR takes the new coefficients exactly with the first sample word holding it.

`include "sw_assert.svh"

module sw_front_end
  import sw_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    soft_rst_i,
    // Only the front-end fields and the two load strobes are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_ctrl_t              mode_ctrl_i,
    input  mode_cfg_t               cfg_active_i,
    input  mode_cfg_t               cfg_pending_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  adc_word_t               adc_i,
    input  logic                    fe_switch_i,
    output sample_word_t            sample_o,
    output logic         [LANE_W:0] clip_o
);

  typedef logic signed [FIR_TAPS-1:0][COEF_W-1:0] coef_set_t;

  localparam adc_code_t CodeMin = '0;
  localparam adc_code_t CodeMax = '1;

  logic                       restart;
  logic                       clear;
  logic                       accept_switch;

  logic        [  GAIN_W-1:0] gain_q;
  logic signed [OFFSET_W-1:0] offset_q;
  decim_e                     decim_q;
  coef_set_t                  coef_q;
  coef_set_t                  coef_stage_q;

  logic                       switch_wait_q;
  adc_word_t                  adc_q;
  logic                       adc_switch_q;
  logic                       gain_valid_q;
  sample_t     [   LANES-1:0] gain_word_q;
  sample_t     [   LANES-1:0] gain_sample;
  logic                       gain_switch_q;
  logic                       decim_valid;
  sample_t     [   LANES-1:0] decim_sample;
  logic                       decim_switch;
  logic                       decim_switch_next;
  logic        [    LANE_W:0] clip_count;
  logic        [    LANE_W:0] clip_q;

  assign restart = mode_ctrl_i.load_active | mode_ctrl_i.switch_now;
  assign clear = restart | soft_rst_i;
  assign accept_switch = fe_switch_i & ~clear;

  // Working copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
      offset_q <= '0;
      decim_q <= DECIM_1;
      coef_q <= '0;
      coef_stage_q <= '0;
    end else if (mode_ctrl_i.load_active) begin
      gain_q <= cfg_active_i.fe.gain;
      offset_q <= cfg_active_i.fe.offset;
      decim_q <= cfg_active_i.fe.decim;
      coef_q <= cfg_active_i.fe.coef;
      coef_stage_q <= cfg_active_i.fe.coef;
    end else if (mode_ctrl_i.switch_now) begin
      gain_q <= cfg_pending_i.fe.gain;
      offset_q <= cfg_pending_i.fe.offset;
      decim_q <= cfg_pending_i.fe.decim;
      coef_q <= cfg_pending_i.fe.coef;
      coef_stage_q <= cfg_pending_i.fe.coef;
    end else if (soft_rst_i) begin
      gain_q <= '0;
      offset_q <= '0;
      decim_q <= DECIM_1;
      coef_q <= '0;
      coef_stage_q <= '0;
    end else begin
      if (fe_switch_i) begin
        gain_q <= cfg_pending_i.fe.gain;
        offset_q <= cfg_pending_i.fe.offset;
        coef_stage_q <= cfg_pending_i.fe.coef;
      end
      if (decim_switch_next) begin
        coef_q <= coef_stage_q;
      end
    end
  end

  // Input register and switch marker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
      adc_switch_q <= 1'b0;
      switch_wait_q <= 1'b0;
    end else if (soft_rst_i) begin
      adc_q <= '0;
      adc_switch_q <= 1'b0;
      switch_wait_q <= 1'b0;
    end else begin
      adc_q <= adc_i;
      adc_switch_q <= adc_i.valid & (accept_switch | (switch_wait_q & ~restart));
      switch_wait_q <= ~adc_i.valid & (accept_switch | (switch_wait_q & ~restart));
    end
  end

  // Clip count
  always_comb begin
    clip_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (adc_i.code[lane] == CodeMin || adc_i.code[lane] == CodeMax) begin
        clip_count = clip_count + (LANE_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_q <= '0;
    end else if (soft_rst_i || !adc_i.valid) begin
      clip_q <= '0;
    end else begin
      clip_q <= clip_count;
    end
  end

  assign clip_o = clip_q;

  // Offset and gain
  for (genvar lane = 0; lane < LANES; lane++) begin : g_gain
    sw_fe_gain u_gain (
        .code_i  (adc_q.code[lane]),
        .offset_i(offset_q),
        .gain_i  (gain_q),
        .sample_o(gain_sample[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q  <= 1'b0;
      gain_word_q   <= '0;
      gain_switch_q <= 1'b0;
    end else if (clear) begin
      gain_valid_q  <= 1'b0;
      gain_word_q   <= '0;
      gain_switch_q <= 1'b0;
    end else begin
      gain_valid_q  <= adc_q.valid;
      gain_switch_q <= adc_q.valid & adc_switch_q;
      if (adc_q.valid) begin
        gain_word_q <= gain_sample;
      end
    end
  end

  // Decimation
  sw_fe_decim u_decim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .decim_i      (decim_q),
      .in_valid_i   (gain_valid_q),
      .in_sample_i  (gain_word_q),
      .in_switch_i  (gain_switch_q),
      .out_valid_o  (decim_valid),
      .out_sample_o (decim_sample),
      .out_switch_o (decim_switch),
      .switch_next_o(decim_switch_next)
  );

  // FIR
  sw_fe_fir u_fir (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (decim_valid),
      .in_sample_i(decim_sample),
      .coef_i     (coef_q),
      .out_o      (sample_o)
  );

  // Assertions
  // The assertion macros use rst_ni in disable iff, which Verilator reports as a sync use
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  logic switch_in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_in_flight_q <= 1'b0;
    end else if (clear || (decim_valid && decim_switch)) begin
      switch_in_flight_q <= 1'b0;
    end else if (accept_switch) begin
      switch_in_flight_q <= 1'b1;
    end
  end

  `SW_ASSERT(SwitchSpacing_A, !(accept_switch && switch_in_flight_q))

  // Exactly the first FIR_TAPS - 1 samples after a restart are fresh
  logic [3:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (clear) begin
      sent_q <= '0;
    end else if (sample_o.valid && sent_q != '1) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fresh_check
    `SW_ASSERT(
        FreshExactly_A,
        !sample_o.valid || sample_o.fresh[lane] == (int'(sent_q) * LANES + lane < FIR_TAPS - 1))
  end

  // Gain stage clamp, against 32-bit arithmetic
  for (genvar lane = 0; lane < LANES; lane++) begin : g_gain_check
    logic signed [31:0] difference;
    logic signed [31:0] exact;
    assign difference = $signed({24'd0, adc_q.code[lane]}) - 32'sd128 - 32'(offset_q);
    assign exact = (difference * $signed({24'd0, gain_q}) + 32'sd8) >>> 4;
    `SW_ASSERT(GainClampHigh_A, !adc_q.valid || exact < 511 || gain_sample[lane] == 10'sd511)
    `SW_ASSERT(GainClampLow_A, !adc_q.valid || exact > -512 || gain_sample[lane] == -10'sd512)
    `SW_ASSERT(GainExact_A,
               !adc_q.valid || exact > 511 || exact < -512 || 32'(gain_sample[lane]) == exact)
  end
`endif

  `SW_ASSERT_KNOWN(AdcValidKnown_A, adc_i.valid)
  `SW_ASSERT(AdcCodeKnown_A, !adc_i.valid || !$isunknown(adc_i.code))
  `SW_ASSERT_KNOWN(ControlKnown_A, {soft_rst_i, fe_switch_i, mode_ctrl_i.load_active,
                                    mode_ctrl_i.switch_now})
  `SW_ASSERT_KNOWN(SampleValidKnown_A, sample_o.valid)
  `SW_ASSERT_KNOWN(ClipKnown_A, clip_o)
  `SW_ASSERT(ClipAtMostLanes_A, clip_o <= (LANE_W + 1)'(LANES))
  `SW_ASSERT(ClipOnlyOnValid_A, clip_o == '0 || $past(adc_i.valid && !soft_rst_i))

endmodule
