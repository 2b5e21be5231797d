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

  // Our own count and one tracked word
  logic [2:0] count_q;
  logic tracking_q;
  logic [2:0] ahead_q;
  logic [7:0] tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      count_q <= count_q + 3'(push_i) - 3'(pop_i);
      if (!tracking_q) begin
        if (push_i && track_i) begin
          tracking_q <= 1'b1;
          ahead_q <= count_q - 3'(pop_i);
          tracked_q <= data_i;
        end
      end else if (pop_i) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // Fill follows pushes and pops, within the depth
      assert (fill == count_q && fill <= 3'(DEPTH));
      assert (valid == (fill != '0));

      // The tracked word stays queued and is at the head when its turn comes
      assert (!tracking_q || ahead_q < fill);
      assert (!tracking_q || ahead_q != '0 || head == tracked_q);

      // Slot of the tracked word, which k-induction needs
      assert (!tracking_q || u_fifo.slots_q[u_fifo.read_q + 2'(ahead_q)] == tracked_q);
      assert (u_fifo.write_q == u_fifo.read_q + 2'(fill));
    end
  end

endmodule
