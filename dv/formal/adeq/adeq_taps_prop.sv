// Taps move only with their increment, hold when frozen and take the initial values at a restart

module adeq_taps_prop
  import sw_pkg::*;
  import sw_adeq_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 soft_rst_i,
    input logic                                 in_valid_i,
    input logic                                 push_i,
    input word_error_t                          push_error_i,
    input logic                                 restart_i,
    input tap_init_t   [EQ_TAPS-1:0]            restart_init_i,
    input logic                                 copy_load_i,
    input logic                                 freeze_i,
    input logic        [        4:0]            mu_shift_i,
    input logic        [        4:0]            leak_shift_i,
    input tap_init_t   [EQ_TAPS-1:0]            tap_init_i,
    input sample_t     [        3:0][LANES-1:0] grad_words_i
);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  tap_t [EQ_TAPS-1:0] tap;

  sw_adeq_update dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .soft_rst_i    (soft_rst_i),
      .in_valid_i    (in_valid_i),
      .push_i        (push_i),
      .push_error_i  (push_error_i),
      .restart_i     (restart_i),
      .restart_init_i(restart_init_i),
      .copy_load_i   (copy_load_i),
      .freeze_i      (freeze_i),
      .mu_shift_i    (mu_shift_i),
      .leak_shift_i  (leak_shift_i),
      .tap_init_i    (tap_init_i),
      .grad_words_i  (grad_words_i),
      .tap_o         (tap)
  );

  // What the last clock asked of the taps
  tap_t [EQ_TAPS-1:0] tap_before_q;
  tap_t [EQ_TAPS-1:0] loaded_q;
  logic [EQ_TAPS-1:0] rising_q;
  logic [EQ_TAPS-1:0] falling_q;
  logic updated_q;
  logic hold_q;
  logic restart_q;
  logic soft_q;
  logic settling_q;

  always_ff @(posedge clk_i) begin
    tap_before_q <= tap;
    settling_q <= rst_n && !soft_rst_i && copy_load_i;
    updated_q <= rst_n && !soft_rst_i && !restart_i && in_valid_i && !freeze_i && !settling_q;
    hold_q <= rst_n && !soft_rst_i && !restart_i && (!in_valid_i || freeze_i || settling_q);
    restart_q <= rst_n && !soft_rst_i && restart_i;
    soft_q <= rst_n && soft_rst_i;
    for (int k = 0; k < EQ_TAPS; k++) begin
      loaded_q[k]  <= tap_t'(restart_init_i[k]) <<< INIT_SHIFT;
      rising_q[k]  <= dut.increment[k] > 0;
      falling_q[k] <= dut.increment[k] < 0;
    end
  end

  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      for (int k = 0; k < EQ_TAPS; k++) begin
        // no wrap: a tap moves in the direction of its increment or stays at a limit
        assert (!updated_q || ((!rising_q[k] || tap[k] >= tap_before_q[k]) &&
                               (!falling_q[k] || tap[k] <= tap_before_q[k]) &&
                               (rising_q[k] || falling_q[k] || tap[k] == tap_before_q[k])));
        // freeze: no word, a frozen word or the clock after a load changes no tap
        assert (!hold_q || tap[k] == tap_before_q[k]);
        // restart: every load or re-init sets the initial value
        assert (!restart_q || tap[k] == loaded_q[k]);
        // soft reset: taps return to their reset value
        assert (!soft_q || tap[k] == '0);
      end
    end
  end

endmodule
