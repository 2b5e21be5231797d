// Pending level re-init request of the Viterbi detector.
// A request waits until the first accepted word whose lane-0 index is at or past the
// request's index. Whether the next word is that word is decided a clock ahead from the
// index of the word before it plus four, so the level select on the metric path reads only
// registers. The first word after a reset therefore never takes a request.

`include "sw_assert.svh"

module sw_vit_reinit
  import sw_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          soft_rst_i,
    input  logic          clear_i,
    input  logic          advance_i,
    input  bit_index_t    index_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the baseline and tap flags belong to other units
    input  adapt_reinit_t request_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          due_o
);

  logic pending_q;
  logic pending_d;
  bit_index_t index_q;
  bit_index_t index_d;
  logic known_q;
  logic known_d;
  bit_index_t next_q;
  bit_index_t next_d;
  logic due_q;
  logic due_d;
  logic applied;

  assign applied = advance_i && due_q;

  // A newer request keeps the flag and moves the index
  always_comb begin
    pending_d = (pending_q && !applied) || (request_i.valid && request_i.levels);
    index_d = request_i.valid ? request_i.index : index_q;
    known_d = known_q || advance_i;
    next_d = advance_i ? index_i + INDEX_W'(LANES) : next_q;
    due_d = pending_d && known_d && !index_before(next_d, index_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      index_q <= '0;
      known_q <= 1'b0;
      next_q <= '0;
      due_q <= 1'b0;
    end else if (soft_rst_i) begin
      pending_q <= 1'b0;
      index_q <= '0;
      known_q <= 1'b0;
      next_q <= '0;
      due_q <= 1'b0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      index_q <= index_d;
      known_q <= known_d;
      next_q <= next_d;
      due_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
      index_q <= index_d;
      known_q <= known_d;
      next_q <= next_d;
      due_q <= due_d;
    end
  end

  assign due_o = due_q;

  function automatic logic index_before(bit_index_t index, bit_index_t limit);
    bit_index_t difference;
    difference = index - limit;
    return difference[INDEX_W-1];
  endfunction

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  logic reached;
  assign reached = !index_before(index_i, index_q);
`endif
  `SW_ASSERT(index_follows, !(advance_i && !soft_rst_i && known_q) || index_i == next_q)
  `SW_ASSERT(never_early, !(advance_i && due_q) || !index_before(index_i, index_q))
  `SW_ASSERT(never_late, !(advance_i && known_q && pending_q && reached) || due_q)
  `SW_ASSERT(once, advance_i && due_q && !request_i.valid |=> !pending_q)
  `SW_ASSERT_KNOWN(due_known, due_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
