// A taps re-init is applied exactly at its word and leaves the initial taps behind

module adeq_reinit_prop
  import sw_pkg::*;
  import sw_adeq_pkg::*;
(
    input logic           clk_i,
    input logic           soft_rst_i,
    input mode_ctrl_t     mode_ctrl_i,
    input mode_cfg_t      cfg_active_i,
    input mode_cfg_t      cfg_pending_i,
    input adapt_ctrl_t    adapt_ctrl_i,
    input defect_state_t  defect_i,
    input bit_word_t      bit_word_i,
    input decision_word_t decision_i,
    input adapt_reinit_t  reinit_i
);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  bit_word_t eq_word;
  detector_error_t error;
  logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] tap;

  sw_adeq dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .adapt_ctrl_i (adapt_ctrl_i),
      .defect_i     (defect_i),
      .bit_word_i   (bit_word_i),
      .decision_i   (decision_i),
      .reinit_i     (reinit_i),
      .eq_word_o    (eq_word),
      .error_o      (error),
      .tap_o        (tap)
  );

  // The request and the working copy's initial taps, kept from the ports alone
  logic accepted;
  logic command;
  logic due;
  logic apply;
  logic pending_q;
  bit_index_t index_q;
  tap_init_t [EQ_TAPS-1:0] init_q;
  logic applied_q;
  bit_index_t distance;

  assign accepted = bit_word_i.valid && !soft_rst_i;
  assign command = mode_ctrl_i.load_active || mode_ctrl_i.switch_now;
  assign distance = bit_word_i.index - index_q;
  assign due = !distance[INDEX_W-1];
  assign apply = accepted && pending_q && due && !command;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i || mode_ctrl_i.switch_now) begin
      pending_q <= 1'b0;
      index_q   <= '0;
    end else if (reinit_i.valid) begin
      pending_q <= (pending_q && !apply) || reinit_i.taps;
      index_q   <= reinit_i.index;
    end else if (apply) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      init_q <= '0;
    end else if (mode_ctrl_i.load_active) begin
      init_q <= cfg_active_i.eq.tap_init;
    end else if (mode_ctrl_i.switch_now || (accepted && bit_word_i.tag.active)) begin
      init_q <= cfg_pending_i.eq.tap_init;
    end
  end

  always_ff @(posedge clk_i) begin
    applied_q <= rst_n && apply;
  end

  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      // applied exactly when due, never to a word with sd(i, index) < 0
      assert (dut.reinit_apply == apply);
      assert (!dut.reinit_apply || (pending_q && due));
      // the request held in the unit is the one seen at the ports
      assert (dut.reinit_taps_q == pending_q);
      assert (!pending_q || dut.reinit_index_q == index_q);
      assert (dut.working_q.tap_init == init_q);
      for (int k = 0; k < EQ_TAPS; k++) begin
        // taps: every tap equals its initial value in the clock after the re-init
        assert (!applied_q || tap[k] == tap_t'(init_q[k]) <<< INIT_SHIFT);
      end
    end
  end

endmodule
