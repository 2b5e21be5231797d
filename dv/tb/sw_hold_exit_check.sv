// HOLD exit after a defect, checked on the whole top level

`include "sw_assert.svh"

module sw_hold_exit_check
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         soft_rst_i,
    input logic         load_active_i,
    input defect_cond_t cond_i,
    input lock_state_e  lock_state_i
);

  // Up to ceil(4095 / 4) + 1 clean words
  localparam int CLEAN_W = 11;
  localparam logic [CLEAN_W-1:0] CLEAN_MAX = '1;

  // Clean condition words since the last defective one, and the post-guard its stop owes
  logic seen_q;
  logic was_defective_q;
  logic [CLEAN_W-1:0] clean_q;
  logic [CLEAN_W-1:0] since_stop_q;
  post_guard_t guard_q;
  logic [CLEAN_W+1:0] guard_spent;
  logic [CLEAN_W+1:0] guard_left;
  logic [CLEAN_W-1:0] clean_next;
  post_guard_t guard_next;
  logic [CLEAN_W-1:0] exit_words;
  logic exit_due;
  logic in_hold;

  assign clean_next = (clean_q == CLEAN_MAX) ? CLEAN_MAX : clean_q + 1'b1;
  assign guard_spent = {since_stop_q, 2'b00};
  assign guard_left = ((CLEAN_W + 2)'(guard_q) > guard_spent) ?
      (CLEAN_W + 2)'(guard_q) - guard_spent : '0;

  // A stop owes its own G or what is left of the previous stop's guard, the larger
  assign guard_next = !was_defective_q ? guard_q :
      (guard_left > (CLEAN_W + 2)'(cond_i.post_guard)) ? POST_GUARD_W'(guard_left) :
      cond_i.post_guard;
  assign exit_words = CLEAN_W'((13'(guard_next) + 13'd3) >> 2) + 1'b1;
  assign exit_due = cond_i.valid && !cond_i.defective && !soft_rst_i && seen_q &&
      clean_next >= exit_words;
  assign in_hold = lock_state_i == LOCK_HOLD || lock_state_i == LOCK_HOLD_EXPIRED;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      was_defective_q <= 1'b0;
      clean_q <= '0;
      since_stop_q <= CLEAN_MAX;
      guard_q <= '0;
    end else if (soft_rst_i) begin
      seen_q <= 1'b0;
      was_defective_q <= 1'b0;
      clean_q <= '0;
      since_stop_q <= CLEAN_MAX;
      guard_q <= '0;
    end else if (cond_i.valid) begin
      if (!cond_i.defective && was_defective_q) since_stop_q <= CLEAN_W'(1);
      else if (since_stop_q != CLEAN_MAX) since_stop_q <= since_stop_q + 1'b1;
      if (cond_i.defective) begin
        seen_q  <= 1'b1;
        clean_q <= '0;
      end else begin
        guard_q <= guard_next;
        clean_q <= clean_next;
      end
      was_defective_q <= cond_i.defective;
    end
  end

  // A mode load in the clock after the condition word drops the decision word that would
  // end HOLD, so the check waits for the next one then
  `SW_ASSERT(HoldExitAfterDefect_A, exit_due ##1 !load_active_i |-> ##2 !in_hold)

endmodule

bind sw_prml_top sw_hold_exit_check u_hold_exit_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .soft_rst_i   (soft_rst),
    .load_active_i(mode_ctrl.load_active),
    .cond_i       (u_defect.cond),
    .lock_state_i (lock_state)
);
