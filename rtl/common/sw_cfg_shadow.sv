// Working copy of a unit's mode fields

module sw_cfg_shadow #(
    parameter int WIDTH = 8
) (
    input  logic             clk_i,
    // Assertions with $past sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             load_active_i,
    input  logic             load_pending_i,
    input  logic [WIDTH-1:0] active_i,
    input  logic [WIDTH-1:0] pending_i,
    output logic [WIDTH-1:0] q_o
);

  `include "sw_assert.svh"

  logic [WIDTH-1:0] copy_d;
  logic [WIDTH-1:0] copy_q;

  always_comb begin
    copy_d = copy_q;
    if (load_active_i) begin
      copy_d = active_i;
    end else if (load_pending_i) begin
      copy_d = pending_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
    end else begin
      copy_q <= copy_d;
    end
  end

  assign q_o = copy_q;

  // Load rules
  `SW_ASSERT(ChangesOnlyOnLoad_A, !load_active_i && !load_pending_i |=> $stable(copy_q))
  `SW_ASSERT(ActiveLoadTakesActive_A, load_active_i |=> copy_q == $past(active_i))
  `SW_ASSERT(PendingLoadTakesPending_A, !load_active_i && load_pending_i |=> copy_q == $past
                                        (pending_i))
  `SW_ASSERT_KNOWN(LoadKnown_A, {load_active_i, load_pending_i})

endmodule
