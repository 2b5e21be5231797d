// Word-gated delay line keeps every word, their order and the exact latency

module detect_delay_prop (
    input logic clk_i,
    input logic soft_rst_i,
    input logic in_valid_i
);

  localparam int WORDS = 4;
  localparam int CLOCKS = 3;
  localparam int WIDTH = 6;

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  // Each word carries its own sequence number
  logic [WIDTH-1:0] entered_q;
  logic [WIDTH-1:0] left_q;
  logic out_valid;
  logic [WIDTH-1:0] out_data;

  sw_word_delay #(
      .WORDS (WORDS),
      .CLOCKS(CLOCKS),
      .WIDTH (WIDTH)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .soft_rst_i (soft_rst_i),
      .in_valid_i (in_valid_i),
      .in_data_i  (entered_q),
      .out_valid_o(out_valid),
      .out_data_o (out_data)
  );

  // Entry history over CLOCKS clocks
  logic [CLOCKS-1:0] entry_q;
  logic [CLOCKS-1:0] entry_full_q;
  logic [CLOCKS-1:0] soft_q;
  logic [3:0] filled_q;
  logic [WIDTH-1:0] in_flight;

  assign in_flight = entered_q - left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      entered_q <= '0;
      left_q <= '0;
      entry_q <= '0;
      entry_full_q <= '0;
      soft_q <= '0;
      filled_q <= '0;
    end else begin
      entered_q <= soft_rst_i ? '0 : entered_q + WIDTH'(in_valid_i);
      left_q <= soft_rst_i ? '0 : left_q + WIDTH'(out_valid);
      entry_q <= {entry_q[CLOCKS-2:0], in_valid_i && !soft_rst_i};
      entry_full_q <= {entry_full_q[CLOCKS-2:0], filled_q == 4'(WORDS)};
      if (soft_rst_i) filled_q <= '0;
      else if (in_valid_i && filled_q != 4'(WORDS)) filled_q <= filled_q + 1'b1;
      soft_q <= {soft_q[CLOCKS-2:0], soft_rst_i};
    end
  end

  // Unbounded proof at 4 words, 3 clocks and 6-bit sequence numbers
  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      // order: the leaving word is the next one due since the last reset
      assert (!out_valid || out_data == left_q);
      // latency: a word leaves exactly when entry number WORDS + k was CLOCKS clocks ago
      assert (out_valid == (entry_q[CLOCKS-1] && soft_q == '0 && entry_full_q[CLOCKS-1]));
      // conservation: no more words in flight than the line holds
      assert (in_flight <= WIDTH'(WORDS + CLOCKS));
    end
  end

endmodule
