// Tap update of the adaptive equalizer: error queue, gradient, step, leak and saturation.
// Errors are pushed on the output side, four clocks behind the input, and popped at the
// arrival of every input word from word 6 on, so the error of output word m - 6 comes back
// at word m whatever the bubbles. The gradient of that error is registered at word m and
// added to the taps at word m + 1, together with the leak, unless the taps are frozen.

`include "sw_assert.svh"

module sw_adeq_update
  import sw_pkg::*;
  import sw_adeq_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 soft_rst_i,
    input  logic                                 in_valid_i,
    input  logic                                 push_i,
    input  word_error_t                          push_error_i,
    input  logic                                 restart_i,
    input  tap_init_t   [EQ_TAPS-1:0]            restart_init_i,
    input  logic                                 copy_load_i,
    input  logic                                 freeze_i,
    input  logic        [        4:0]            mu_shift_i,
    input  logic        [        4:0]            leak_shift_i,
    input  tap_init_t   [EQ_TAPS-1:0]            tap_init_i,
    input  sample_t     [        3:0][LANES-1:0] grad_words_i,
    output tap_t        [EQ_TAPS-1:0]            tap_o
);

  localparam int LEAK_ZERO_SHIFT = LEAK_W - 1;
  localparam int POP_COUNT_W = 3;
  localparam int NEG_COUNT_W = 3;

  typedef logic signed [LEAK_W-1:0] leak_t;
  typedef logic signed [UPDATE_W-1:0] update_t;

  word_error_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_FILL_W-1:0] fill_q;
  logic [QUEUE_FILL_W-1:0] write_entry;
  logic [POP_COUNT_W-1:0] arrived_q;
  logic pop;
  logic settling_q;
  logic update;
  sample_t [WINDOW-1:0] window;
  grad_t half_q;
  logic leak_on_q;
  leak_t leak_mask_q;
  leak_t [EQ_TAPS-1:0] leak_high_q;
  leak_t [EQ_TAPS-1:0] leak_low_q;
  logic [NEG_COUNT_W-1:0] negatives;
  grad_t [EQ_TAPS-1:0][LANES-1:0] term;
  grad_t [EQ_TAPS-1:0] gradient;
  grad_t [EQ_TAPS-1:0] gradient_q;
  tap_t [EQ_TAPS-1:0] tap_q;
  update_t [EQ_TAPS-1:0] increment;
  tap_t [EQ_TAPS-1:0] tap_next;

  // Error queue, oldest entry at 0, shifted down at every pop
  assign pop = in_valid_i && (arrived_q == POP_COUNT_W'(POP_START));
  assign write_entry = fill_q - QUEUE_FILL_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q    <= '0;
      arrived_q <= '0;
    end else if (soft_rst_i) begin
      fill_q    <= '0;
      arrived_q <= '0;
    end else begin
      fill_q <= fill_q + QUEUE_FILL_W'(push_i) - QUEUE_FILL_W'(pop);
      if (in_valid_i && arrived_q != POP_COUNT_W'(POP_START)) arrived_q <= arrived_q + 1'b1;
    end
  end

  // A restart idles every queued error but keeps the entries, so push and pop stay in step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else if (soft_rst_i) begin
      queue_q <= '0;
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        automatic word_error_t kept = queue_q[entry];
        if (pop) kept = (entry == QUEUE_DEPTH - 1) ? '0 : queue_q[entry+1];
        if (restart_i) begin
          for (int lane = 0; lane < LANES; lane++) kept[lane].active = 1'b0;
        end
        if (push_i && write_entry == QUEUE_FILL_W'(entry)) kept = push_error_i;
        queue_q[entry] <= kept;
      end
    end
  end

  // Step and leak constants follow the working copy one clock late. They are stale only in
  // the clock after a load, where the update is held (see settling_q).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q      <= '0;
      leak_on_q   <= 1'b0;
      leak_mask_q <= '0;
      leak_high_q <= '0;
      leak_low_q  <= '0;
    end else if (soft_rst_i) begin
      half_q      <= '0;
      leak_on_q   <= 1'b0;
      leak_mask_q <= '0;
      leak_high_q <= '0;
      leak_low_q  <= '0;
    end else begin
      automatic logic  leak_on = leak_shift_i != '0 && leak_shift_i < 5'(LEAK_ZERO_SHIFT);
      automatic leak_t mask = (leak_t'(1) <<< leak_shift_i) - 1'b1;
      half_q <= '0;
      if (mu_shift_i != '0 && mu_shift_i < 5'(MU_ZERO_SHIFT)) begin
        half_q <= grad_t'(1) <<< (mu_shift_i - 1'b1);
      end
      leak_on_q   <= leak_on;
      leak_mask_q <= leak_on ? mask : '0;
      for (int tap = 0; tap < EQ_TAPS; tap++) begin
        automatic
        leak_t
        target = (leak_t'(tap_init_i[tap]) <<< INIT_SHIFT) + (leak_t'(1) <<< (leak_shift_i - 1'b1));
        leak_high_q[tap] <= leak_on ? leak_t'(target >>> leak_shift_i) : leak_t'(0);
        leak_low_q[tap]  <= leak_on ? target & mask : '0;
      end
    end
  end

  // The first update after a restart is zero anyway: its gradient holds no error and the
  // taps sit on their initial values, where the leak rounds to zero. So in the clock after
  // a load we hold the taps and drop the gradient instead of waiting for the constants.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settling_q <= 1'b0;
    end else begin
      settling_q <= copy_load_i && !soft_rst_i;
    end
  end

  // Gradient of the popped error
  assign window = window_of(grad_words_i);

  // A negative lane term is added inverted, and the carries that complete the negations
  // are counted once for all taps, so that each tap sum is one carry-save tree
  always_comb begin
    negatives = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      negatives = negatives + NEG_COUNT_W'(queue_q[0][lane].active && queue_q[0][lane].negative);
    end
  end

  always_comb begin
    for (int tap = 0; tap < EQ_TAPS; tap++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic
        grad_t
        shifted = grad_t'(window[lane-tap+EQ_TAPS-1]) <<< queue_q[0][lane].exponent;
        automatic grad_t invert = {GRAD_W{queue_q[0][lane].negative}};
        term[tap][lane] = queue_q[0][lane].active ? shifted ^ invert : '0;
      end
      gradient[tap] = half_q + grad_t'(negatives) + term[tap][0] + term[tap][1] + term[tap][2] +
          term[tap][3];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gradient_q <= '0;
    end else if (soft_rst_i || restart_i || settling_q) begin
      gradient_q <= '0;
    end else if (in_valid_i) begin
      gradient_q <= pop ? gradient : '0;
    end
  end

  // Step, leak and saturation. The leak (T - c) >>> lk of the target T = 64 init + half is
  // split as (T >>> lk) - (c >>> lk) - borrow, where the borrow compares the low lk bits,
  // so that the tap loop holds a single carry chain.
  always_comb begin
    for (int tap = 0; tap < EQ_TAPS; tap++) begin
      automatic update_t step = '0;
      automatic leak_t tap_high = '0;
      automatic logic borrow = 1'b0;
      automatic update_t sum;
      if (mu_shift_i < 5'(MU_ZERO_SHIFT)) step = update_t'(gradient_q[tap]) >>> mu_shift_i;
      if (leak_on_q) begin
        tap_high = leak_t'(tap_q[tap]) >>> leak_shift_i;
        borrow   = leak_low_q[tap] < (leak_t'(tap_q[tap]) & leak_mask_q);
      end
      increment[tap] = step + update_t'(leak_high_q[tap]) - update_t'(tap_high) - update_t'(borrow);
      // Yosys folds the single-use increment into one adder tree with the tap, and the
      // proof sees the sum as tap plus increment
      sum = update_t'(tap_q[tap]) + increment[tap];
      // The sum fits a tap when its bits above the tap's sign bit all equal that sign bit
      if (sum[UPDATE_W-1:EQ_TAP_W-1] == '0 || sum[UPDATE_W-1:EQ_TAP_W-1] == '1) begin
        tap_next[tap] = tap_t'(sum);
      end else begin
        tap_next[tap] = sum[UPDATE_W-1] ? TAP_MIN : TAP_MAX;
      end
    end
  end

  assign update = in_valid_i && !freeze_i && !settling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else if (soft_rst_i) begin
      tap_q <= '0;
    end else if (restart_i) begin
      for (int tap = 0; tap < EQ_TAPS; tap++) begin
        tap_q[tap] <= tap_t'(restart_init_i[tap]) <<< INIT_SHIFT;
      end
    end else if (update) begin
      tap_q <= tap_next;
    end
  end

  assign tap_o = tap_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(taps_known, tap_q)

`ifndef SYNTHESIS
  // Queue holds at most five errors and never runs dry at a pop
  `SW_ASSERT(queue_never_overfills, fill_q <= QUEUE_FILL_W'(QUEUE_MAX_FILL))
  `SW_ASSERT(pop_finds_error, !pop || fill_q != '0)

  // Tap, increment and request of the last clock
  tap_t [EQ_TAPS-1:0] tap_before_q;
  logic [EQ_TAPS-1:0] rising_q;
  logic [EQ_TAPS-1:0] falling_q;
  logic updated_q;
  logic soft_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_before_q <= '0;
      rising_q <= '0;
      falling_q <= '0;
      updated_q <= 1'b0;
      soft_q <= 1'b0;
    end else begin
      tap_before_q <= tap_q;
      updated_q <= !soft_rst_i && !restart_i && update;
      soft_q <= soft_rst_i;
      for (int tap = 0; tap < EQ_TAPS; tap++) begin
        rising_q[tap]  <= increment[tap] > 0;
        falling_q[tap] <= increment[tap] < 0;
      end
    end
  end

  // A tap moves in the direction of its increment or stays at a limit, so it never wraps
  for (genvar tap = 0; tap < EQ_TAPS; tap++) begin : gen_no_wrap
    `SW_ASSERT(tap_moves_with_increment,
               updated_q |-> (!rising_q[tap] || tap_q[tap] >=
               tap_before_q[tap]) && (!falling_q[tap] || tap_q[tap] <= tap_before_q[tap]) &&
               (rising_q[tap] || falling_q[tap] || tap_q[tap] == tap_before_q[tap]))
  end

  `SW_ASSERT(soft_reset_clears_taps, soft_q |-> tap_q == '0)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
