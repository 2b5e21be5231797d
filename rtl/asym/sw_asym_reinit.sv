// Pending baseline re-init request: taken by the first accepted bit word whose lane-0 index
// is at or past the request's index

`include "sw_assert.svh"

module sw_asym_reinit
  import sw_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          soft_rst_i,
    input  logic          clear_i,
    input  logic          advance_i,
    input  bit_index_t    index_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the tap and level flags belong to other units
    input  adapt_reinit_t request_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          apply_o
);

  logic pending_q;
  bit_index_t index_q;
  bit_index_t distance;
  logic apply;

  assign distance = index_i - index_q;
  assign apply = advance_i && pending_q && !distance[INDEX_W-1];

  // A newer request keeps the flag and moves the index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      index_q   <= '0;
    end else if (soft_rst_i) begin
      pending_q <= 1'b0;
      index_q   <= '0;
    end else begin
      pending_q <= !clear_i && ((pending_q && !apply) || (request_i.valid && request_i.baseline));
      if (request_i.valid) index_q <= request_i.index;
    end
  end

  assign apply_o = apply;

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
  `SW_ASSERT(apply_needs_request, !apply_o || pending_q)
  `SW_ASSERT(applied_once, apply_o && !request_i.valid |=> !pending_q)
  `SW_ASSERT_KNOWN(apply_known, apply_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
