// Run-length guarantees of the RLL corrector with a fixed mode

module detect_runs_prop
  import sw_pkg::*;
(
    input logic                clk_i,
    input logic                in_valid_i,
    input sample_t [LANES-1:0] sample_i,
    input target_e             target_i,
    input rll_e                rll_i,
    input logic                rll_enable_i
);

  // Reset in the first clock, mode loaded in the second
  logic [1:0] start_q = '0;
  logic rst_n;
  logic load;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd3) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);
  assign load  = (start_q == 2'd1);

  mode_ctrl_t mode_ctrl;
  mode_cfg_t cfg;
  bit_word_t bit_word;
  decision_word_t decision;
  detect_word_t detect;
  logic [2:0] corrections;

  always_comb begin
    mode_ctrl = '0;
    mode_ctrl.load_active = load;
    cfg = '0;
    cfg.detect.target = target_i;
    cfg.detect.rll = rll_i;
    cfg.detect.rll_enable = rll_enable_i;
    bit_word = '0;
    bit_word.valid = in_valid_i && start_q == 2'd3;
    bit_word.sample = sample_i;
  end

  sw_detect dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soft_rst_i       (1'b0),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg),
      .cfg_pending_i    (cfg),
      .bit_word_i       (bit_word),
      .lock_state_i     (LOCK_TRACK),
      .decision_o       (decision),
      .detect_o         (detect),
      .rll_corrections_o(corrections)
  );

  // Mode as loaded
  target_e target_q;
  rll_e rll_q;
  logic enable_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      target_q <= target_i;
      rll_q <= rll_i;
      enable_q <= rll_enable_i;
    end
  end

  // Runs of the decision stream, the first run excluded
  logic started_q;
  logic value_q;
  logic [2:0] length_q;
  logic started;
  logic value;
  logic [2:0] length;
  logic [2:0] legal;
  logic short_run;
  logic short_unflagged;

  always_comb begin
    started = started_q;
    value = value_q;
    length = length_q;
    legal = (rll_q == RLL_D2) ? 3'd3 : 3'd2;
    short_run = 1'b0;
    short_unflagged = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!started) begin
        started = 1'b1;
        value   = decision.bits[lane];
        length  = 3'd1;
      end else if (decision.bits[lane] == value) begin
        if (length != 3'd7) length = length + 1'b1;
      end else begin
        if (length < legal) begin
          short_run = 1'b1;
          if (!decision.corrected[lane]) short_unflagged = 1'b1;
        end
        value  = decision.bits[lane];
        length = 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      value_q   <= 1'b0;
      length_q  <= '0;
    end else if (decision.valid) begin
      started_q <= started;
      value_q   <= value;
      length_q  <= length;
    end
  end

  // Run rules while the mode is fixed
  always_comb begin
    if (rst_n && decision.valid) begin
      // PR(a,b,a): every run after the first is legal
      assert (!(enable_q && target_q == TARGET_ABA && short_run));
      // either target: a short run is closed by a flipped bit
      assert (!(enable_q && short_unflagged));
      // correction off: raw bits pass
      assert (enable_q || decision.bits == decision.raw);
    end
  end

endmodule
