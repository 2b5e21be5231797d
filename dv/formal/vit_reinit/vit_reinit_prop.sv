// Level re-init request: never early, never late, once, against our own copy of the rule

module vit_reinit_prop
  import sw_pkg::*;
(
    input logic          clk_i,
    input logic          soft_rst_i,
    input logic          clear_i,
    input logic          advance_i,
    input bit_index_t    index_i,
    input adapt_reinit_t request_i
);

  `include "reinit_start.svh"

  logic due;

  sw_vit_reinit dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(soft_rst_i),
      .clear_i   (clear_i),
      .advance_i (advance_i),
      .index_i   (index_i),
      .request_i (request_i),
      .due_o     (due)
  );

  // Our own copy: the pending flag, the newest index and the word stream
  logic pending_q;
  bit_index_t target_q;
  logic seen_q;
  bit_index_t next_q;
  logic [1:0] taken_q;
  logic accepted;
  logic applied;

  assign accepted = rst_n && !soft_rst_i && advance_i;
  assign applied  = accepted && due;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      pending_q <= 1'b0;
      target_q <= '0;
      seen_q <= 1'b0;
      next_q <= '0;
      taken_q <= '0;
    end else begin
      if (accepted) begin
        seen_q <= 1'b1;
        next_q <= index_i + INDEX_W'(LANES);
      end
      if (request_i.valid) target_q <= request_i.index;
      if (clear_i) pending_q <= 1'b0;
      else pending_q <= (pending_q && !applied) || (request_i.valid && request_i.levels);
      // Applications of the same request, counted until a newer one arrives
      if (request_i.valid || clear_i) taken_q <= '0;
      else if (applied && taken_q != 2'd3) taken_q <= taken_q + 1'b1;
    end
  end

  // Words follow each other by four bits, as the compactor counts them
  always_comb begin
    if (rst_n && seen_q && accepted) assume (index_i == next_q);
  end

  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      // the pending flag, index and word stream follow the rule
      assert (dut.pending_q == pending_q);
      assert (dut.known_q == seen_q);
      assert (!seen_q || dut.next_q == next_q);
      assert (dut.due_q == (pending_q && seen_q && !index_before(next_q, target_q)));
      assert (!pending_q || dut.index_q == target_q);
      // never applied to a word before the request's index
      assert (!applied || !index_before(index_i, target_q));
      // applied at the first accepted word at or past it, except the first after a reset
      assert (!(accepted && seen_q && pending_q && !index_before(index_i, target_q)) || due);
      // nothing is applied without a pending request
      assert (!due || pending_q);
      // each request at most once, and nothing stays pending once it is taken
      assert (taken_q <= 2'd1);
      assert (taken_q == 2'd0 || !pending_q);
    end
  end

endmodule
