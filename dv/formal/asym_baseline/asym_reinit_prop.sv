// Baseline re-init request: never early, never late, once, against our own copy of the rule

module asym_reinit_prop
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

  logic apply;

  sw_asym_reinit dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(soft_rst_i),
      .clear_i   (clear_i),
      .advance_i (advance_i),
      .index_i   (index_i),
      .request_i (request_i),
      .apply_o   (apply)
  );

  // Our own copy of the pending flag and the newest index
  logic pending_q;
  bit_index_t target_q;
  logic [1:0] taken_q;
  logic accepted;

  assign accepted = rst_n && !soft_rst_i && advance_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      pending_q <= 1'b0;
      target_q <= '0;
      taken_q <= '0;
    end else begin
      if (request_i.valid) target_q <= request_i.index;
      if (clear_i) pending_q <= 1'b0;
      else pending_q <= (pending_q && !(accepted && apply)) || (request_i.valid && request_i.baseline);
      // Applications of the same request, counted until a newer one arrives
      if (request_i.valid || clear_i) taken_q <= '0;
      else if (accepted && apply && taken_q != 2'd3) taken_q <= taken_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      // the pending flag and index follow the rule
      assert (dut.pending_q == pending_q);
      assert (!pending_q || dut.index_q == target_q);
      // applied exactly at the accepted words at or past the index while one is pending
      assert (apply == (advance_i && pending_q && !index_before(index_i, target_q)));
      // each request at most once, and nothing stays pending once it is taken
      assert (taken_q <= 2'd1);
      assert (taken_q == 2'd0 || !pending_q);
    end
  end

endmodule
