// Any pushed word leaves unchanged, after exactly the words that were queued ahead of it

module flop_fifo_prop (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       push_i,
    input logic [7:0] data_i,
    input logic       pop_i,
    input logic       track_i
);

  localparam int DEPTH = 4;

  logic [7:0] head;
  logic valid;
  logic [2:0] fill;

  sw_flop_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(8)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .head_o (head),
      .valid_o(valid),
      .fill_o (fill)
  );

  // Start in reset, never pop an empty FIFO or push into a full one
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (pop_i) assume (valid);
    if (push_i && !pop_i) assume (fill < 3'(DEPTH));
  end

  // Words pushed and popped since the last flush, modulo 8, and one tracked word with its
  // own push number
  logic [2:0] pushed_q;
  logic [2:0] popped_q;
  logic tracking_q;
  logic [2:0] number_q;
  logic [7:0] tracked_q;
  logic [2:0] ahead;

  assign ahead = number_q - popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      tracking_q <= 1'b0;
      number_q <= '0;
      tracked_q <= '0;
    end else if (flush_i) begin
      pushed_q <= '0;
      popped_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      pushed_q <= pushed_q + 3'(push_i);
      popped_q <= popped_q + 3'(pop_i);
      if (tracking_q && pop_i && ahead == '0) begin
        tracking_q <= 1'b0;
      end else if (!tracking_q && push_i && track_i) begin
        tracking_q <= 1'b1;
        number_q <= pushed_q;
        tracked_q <= data_i;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // Fill follows pushes and pops, within the depth
      assert (fill == pushed_q - popped_q && fill <= 3'(DEPTH));
      assert (valid == (fill != '0));

      // The tracked word stays queued and is at the head when its turn comes
      assert (!tracking_q || ahead < fill);
      assert (!tracking_q || ahead != '0 || head == tracked_q);

      // Slot of the tracked word, which k-induction needs
      assert (!tracking_q || u_fifo.slots_q[u_fifo.read_q + 2'(ahead)] == tracked_q);
      assert (u_fifo.write_q == u_fifo.read_q + 2'(fill));
    end
  end

endmodule
