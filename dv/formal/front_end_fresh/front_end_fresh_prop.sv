// Exactly the first 14 samples after a restart or reset leave the front end fresh

module front_end_fresh_prop
  import sw_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   soft_rst_i,
    input logic   load_active_i,
    input logic   switch_now_i,
    input logic   fe_switch_i,
    input decim_e active_decim_i,
    input decim_e pending_decim_i,
    input logic   adc_valid_i
);

  localparam int FRESH_SAMPLES = FIR_TAPS - 1;
  localparam int CHECK_COUNT_W = 4;

  // The flags never depend on the data, so codes, gain, offset and taps are held at zero,
  // which keeps the multipliers out of the proof
  mode_ctrl_t   mode_ctrl;
  mode_cfg_t    cfg_active;
  mode_cfg_t    cfg_pending;
  adc_word_t    adc;
  sample_word_t sample;
  logic [LANE_W:0] clip;

  always_comb begin
    mode_ctrl = '0;
    mode_ctrl.load_active = load_active_i;
    mode_ctrl.switch_now = switch_now_i;
    cfg_active = '0;
    cfg_active.fe.decim = active_decim_i;
    cfg_pending = '0;
    cfg_pending.fe.decim = pending_decim_i;
    adc = '0;
    adc.valid = adc_valid_i;
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  sw_front_end u_front_end (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adc_i        (adc),
      .fe_switch_i  (fe_switch_i),
      .sample_o     (sample),
      .clip_o       (clip)
  );

  // Sample words sent since the last restart, saturating past the fresh ones
  logic restart;
  logic [CHECK_COUNT_W-1:0] sent_q;

  assign restart = load_active_i || switch_now_i || soft_rst_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (restart) begin
      sent_q <= '0;
    end else if (sample.valid && sent_q != '1) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  // Lane l of word w is fresh exactly when 4w + l < 14, and an idle output has no flag
  always_comb begin
    if (rst_ni && started_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assert (!sample.valid ||
                sample.fresh[lane] == (int'(sent_q) * LANES + lane < FRESH_SAMPLES));
      end
      assert (sample.valid || sample.fresh == '0);
    end
  end

  // Induction lemmas: the FIR's count and the flags in its pipeline follow the words sent
  logic [CHECK_COUNT_W+1:0] at_sum;
  logic [CHECK_COUNT_W+1:0] at_product;
  logic [CHECK_COUNT_W+1:0] taken;

  assign at_sum = (CHECK_COUNT_W + 2)'(sent_q) + (CHECK_COUNT_W + 2)'(sample.valid);
  assign at_product = at_sum + (CHECK_COUNT_W + 2)'(u_front_end.u_fir.sum_valid_q);
  assign taken = at_product + (CHECK_COUNT_W + 2)'(u_front_end.u_fir.product_valid_q);

  always_comb begin
    if (rst_ni && started_q) begin
      assert (sent_q == '1 || int'(u_front_end.u_fir.count_q) == (taken < 4 ? int'(taken) : 4));
      assert (sent_q != '1 || u_front_end.u_fir.count_q == 3'd4);
      for (int lane = 0; lane < LANES; lane++) begin
        assert (!u_front_end.u_fir.sum_valid_q || u_front_end.u_fir.sum_fresh_q[lane] ==
                (int'(at_sum) * LANES + lane < FRESH_SAMPLES));
        assert (!u_front_end.u_fir.product_valid_q || u_front_end.u_fir.product_fresh_q[lane] ==
                (int'(at_product) * LANES + lane < FRESH_SAMPLES));
      end
    end
  end

endmodule
