// The packer emits every kept bit once, in order, at the position its ordinal gives

module packer_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input mark_word_t mark_i
);

  localparam int WordBits = 8;

  logic out_valid;
  out_word_t out_word;
  logic [AXIS_DATA_W-1:0] out_fill;
  logic [7:0] held;

  sw_framer_packer #(
      .WORD_BITS (WordBits),
      .QUEUE_BITS(24)
  ) u_packer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .mark_i     (mark_i),
      .out_valid_o(out_valid),
      .out_word_o (out_word),
      .out_fill_o (out_fill),
      .held_o     (held)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Input as the mark stage makes it: at most one packet end and one packet start per
  // word, each at least 12 words after the previous one, and short fills
  logic [LANES-1:0] kept_last;
  logic [LANES-1:0] kept_start;
  logic [LANES-1:0] kept_one;
  logic [4:0] since_last_q;
  logic [4:0] since_start_q;

  assign kept_last  = mark_i.valid ? (mark_i.last & mark_i.keep) : '0;
  assign kept_start = mark_i.valid ? (mark_i.start & mark_i.keep) : '0;
  assign kept_one   = mark_i.valid ? (mark_i.data & mark_i.keep) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_last_q  <= 5'd31;
      since_start_q <= 5'd31;
    end else if (mark_i.valid) begin
      since_last_q  <= (kept_last != '0) ? 5'd0 : (since_last_q == 5'd31) ? 5'd31 : since_last_q + 1'b1;
      since_start_q <= (kept_start != '0) ? 5'd0 :
          (since_start_q == 5'd31) ? 5'd31 : since_start_q + 1'b1;
    end
  end

  // One marked bit at most: data is 1 on it and 0 on every other kept bit
  logic sent_q;

  always_comb begin
    assume ($countones(kept_last) <= 1);
    assume ($countones(kept_start) <= 1);
    if (kept_last != '0) assume (since_last_q >= 5'd12);
    if (kept_start != '0) assume (since_start_q >= 5'd12);
    assume (mark_i.fill < 8'd16);
    assume ($countones(kept_one) <= 1);
    // Erasure equal to data on every kept bit, so the one also tracks its erasure
    if (mark_i.valid) assume ((mark_i.erase & mark_i.keep) == (mark_i.data & mark_i.keep));
    if (sent_q) assume (kept_one == '0);
  end

  // Kept bits before the marked one
  logic [7:0] kept_in_q;
  logic [7:0] before_q;
  logic [7:0] lane_before[LANES];

  always_comb begin
    lane_before[0] = kept_in_q;
    for (int lane = 1; lane < LANES; lane++) begin
      lane_before[lane] = lane_before[lane-1] + 8'(mark_i.valid && mark_i.keep[lane-1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kept_in_q <= '0;
      before_q  <= '0;
      sent_q    <= 1'b0;
    end else begin
      if (mark_i.valid) kept_in_q <= kept_in_q + 8'($countones(mark_i.keep));
      for (int lane = 0; lane < LANES; lane++) begin
        if (kept_one[lane]) begin
          sent_q   <= 1'b1;
          before_q <= lane_before[lane];
        end
      end
    end
  end

  // Real bits out, and where the one comes out
  logic [7:0] real_out_q;
  logic [5:0] real_in_word;
  logic [2:0] one_pos;
  logic got_q;

  assign real_in_word = out_valid ? 6'(out_word.user.count) - 6'($countones(out_fill)) : '0;

  always_comb begin
    one_pos = '0;
    for (int bit_pos = 0; bit_pos < WordBits; bit_pos++) begin
      if (out_word.data[bit_pos]) one_pos = 3'(bit_pos);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      real_out_q <= '0;
      got_q <= 1'b0;
    end else begin
      real_out_q <= real_out_q + 8'(real_in_word);
      if (out_valid && out_word.data != '0) got_q <= 1'b1;
    end
  end

  // The one leaves once, after it entered, at its own position among the real bits
  assert property (@(posedge clk_i) !rst_ni || !out_valid || $countones(out_word.data) <= 1);
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_word.data == '0 || (sent_q && !got_q));
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_word.data == '0
                   || (8'(real_out_q + 8'(one_pos)) == before_q && 6'(one_pos) < real_in_word));

  // No real bit leaves before it entered, and nothing is lost inside
  assert property (@(posedge clk_i) !rst_ni || first_q
                   || kept_in_q == 8'(real_out_q + 8'(real_in_word) + held));

  // Erasures leave with their own bit, and every fill bit is erased
  assert property (@(posedge clk_i) !rst_ni || !out_valid
                   || (out_word.user.erase & ~out_fill) == out_word.data);
  assert property (@(posedge clk_i) !rst_ni || !out_valid
                   || (out_word.user.erase & out_fill) == out_fill);

  // The frame error goes on a packet's last word only
  assert property (@(posedge clk_i) !rst_ni || !out_valid || !out_word.user.frame_error
                   || out_word.last);

  // Real bits first in a word, then fill, then unused positions
  assert property (@(posedge clk_i) !rst_ni || !out_valid
                   || ((out_fill >> real_in_word) << real_in_word) == out_fill);
  assert property (@(posedge clk_i) !rst_ni || !out_valid || out_word.user.count == 6'(WordBits)
                   || ((out_word.data | out_word.user.erase | out_fill) >> out_word.user.count) == '0);

endmodule
