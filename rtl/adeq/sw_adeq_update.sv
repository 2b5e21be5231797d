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
    input  logic                                 load_i,
    input  tap_init_t   [EQ_TAPS-1:0]            load_init_i,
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
  logic [QUEUE_PTR_W:0] write_ptr_q;
  logic [QUEUE_PTR_W:0] read_ptr_q;
  logic [POP_COUNT_W-1:0] arrived_q;
  logic pop;
  word_error_t pop_error;
  sample_t [WINDOW-1:0] window;
  grad_t half;
  logic [NEG_COUNT_W-1:0] negatives;
  grad_t [EQ_TAPS-1:0][LANES-1:0] term;
  grad_t [EQ_TAPS-1:0] gradient;
  grad_t [EQ_TAPS-1:0] gradient_q;
  tap_t [EQ_TAPS-1:0] tap_q;
  update_t [EQ_TAPS-1:0] increment;
  tap_t [EQ_TAPS-1:0] tap_next;

  // Error queue
  assign pop = in_valid_i && (arrived_q == POP_COUNT_W'(POP_START));
  assign pop_error = queue_q[read_ptr_q[QUEUE_PTR_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      arrived_q   <= '0;
    end else if (soft_rst_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      arrived_q   <= '0;
    end else begin
      if (push_i) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      if (in_valid_i && arrived_q != POP_COUNT_W'(POP_START)) arrived_q <= arrived_q + 1'b1;
    end
  end

  // A load idles every queued error but keeps the entries, so push and pop stay in step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else if (soft_rst_i) begin
      queue_q <= '0;
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (push_i && write_ptr_q[QUEUE_PTR_W-1:0] == QUEUE_PTR_W'(entry)) begin
          queue_q[entry] <= push_error_i;
        end else if (load_i) begin
          for (int lane = 0; lane < LANES; lane++) queue_q[entry][lane].active <= 1'b0;
        end
      end
    end
  end

  // Gradient of the popped error, with the rounding half of the step
  assign window = window_of(grad_words_i);

  always_comb begin
    half = '0;
    if (mu_shift_i != '0 && mu_shift_i < 5'(MU_ZERO_SHIFT)) begin
      half = grad_t'(1) <<< (mu_shift_i - 1'b1);
    end
  end

  // A negative lane term is added inverted, and the carries that complete the negations
  // are counted once for all taps, so that each tap sum is one carry-save tree
  always_comb begin
    negatives = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      negatives = negatives + NEG_COUNT_W'(pop_error[lane].active && pop_error[lane].negative);
    end
  end

  always_comb begin
    for (int tap = 0; tap < EQ_TAPS; tap++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic grad_t shifted = grad_t'(window[lane-tap+EQ_TAPS-1]) <<< pop_error[lane].exponent;
        automatic grad_t invert = {GRAD_W{pop_error[lane].negative}};
        term[tap][lane] = pop_error[lane].active ? shifted ^ invert : '0;
      end
      gradient[tap] = half + grad_t'(negatives) + term[tap][0] + term[tap][1] + term[tap][2] +
          term[tap][3];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gradient_q <= '0;
    end else if (soft_rst_i || load_i) begin
      gradient_q <= '0;
    end else if (in_valid_i) begin
      gradient_q <= pop ? gradient : '0;
    end
  end

  // Step, leak and saturation
  always_comb begin
    for (int tap = 0; tap < EQ_TAPS; tap++) begin
      automatic update_t step = '0;
      automatic leak_t   leak = '0;
      automatic update_t sum;
      if (mu_shift_i < 5'(MU_ZERO_SHIFT)) step = update_t'(gradient_q[tap]) >>> mu_shift_i;
      if (leak_shift_i != '0 && leak_shift_i < 5'(LEAK_ZERO_SHIFT)) begin
        leak = (leak_t'(tap_init_i[tap]) <<< INIT_SHIFT) - leak_t'(tap_q[tap]) +
            (leak_t'(1) <<< (leak_shift_i - 1'b1));
        leak = leak >>> leak_shift_i;
      end
      increment[tap] = step + update_t'(leak);
      sum = update_t'(tap_q[tap]) + increment[tap];
      if (sum > update_t'(TAP_MAX)) begin
        tap_next[tap] = TAP_MAX;
      end else if (sum < update_t'(TAP_MIN)) begin
        tap_next[tap] = TAP_MIN;
      end else begin
        tap_next[tap] = tap_t'(sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else if (soft_rst_i) begin
      tap_q <= '0;
    end else if (load_i) begin
      for (int tap = 0; tap < EQ_TAPS; tap++) tap_q[tap] <= tap_t'(load_init_i[tap]) <<< INIT_SHIFT;
    end else if (in_valid_i && !freeze_i) begin
      tap_q <= tap_next;
    end
  end

  assign tap_o = tap_q;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT_KNOWN(taps_known, tap_q)

`ifndef SYNTHESIS
  // Queue holds at most five errors and never runs dry at a pop
  logic [QUEUE_PTR_W:0] fill;
  assign fill = write_ptr_q - read_ptr_q;

  `SW_ASSERT(queue_never_overfills, fill <= (QUEUE_PTR_W + 1)'(QUEUE_MAX_FILL))
  `SW_ASSERT(pop_finds_error, !pop || fill != '0)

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
      updated_q <= !soft_rst_i && !load_i && in_valid_i && !freeze_i;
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
