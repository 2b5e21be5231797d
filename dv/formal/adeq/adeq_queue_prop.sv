// The error queue never overfills or runs dry, and the output valid is the input valid four
// clocks late, under any bubbles, loads and soft resets

module adeq_queue_prop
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
    input decision_word_t decision_i
);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  bit_word_t eq_word;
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
      .eq_word_o    (eq_word),
      .tap_o        (tap)
  );

  // Arrivals of the last four clocks, cleared by a soft reset like the pipeline
  logic [EQ_LAT_CLOCKS-1:0] arrived_q;
  logic [ QUEUE_FILL_W-1:0] fill;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= {arrived_q[EQ_LAT_CLOCKS-2:0], bit_word_i.valid};
    end
  end

  assign fill = dut.u_update.fill_q;

  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      // latency: the output word is valid exactly four clocks after its input word
      assert (eq_word.valid == arrived_q[EQ_LAT_CLOCKS-1]);
      // conservation: at most five errors wait, and a pop always finds one
      assert (fill <= QUEUE_FILL_W'(QUEUE_MAX_FILL));
      assert (!dut.u_update.pop || fill != '0);
    end
  end

endmodule
