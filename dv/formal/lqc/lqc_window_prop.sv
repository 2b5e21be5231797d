// Windows of the check on free words: each word falls into exactly one window, a window
// starts at the word after the previous closing word or at a switch word, and none runs past
// the largest W

module lqc_window_prop
  import sw_pkg::*;
  import sw_lqc_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      soft_rst_i,
    input lqc_word_t word_i
);

  lqc_sums_t sums;

  sw_lqc_window dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .soft_rst_i(soft_rst_i),
      .word_i    (word_i),
      .sums_o    (sums)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // The unit clamps W before it reaches the window
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (word_i.cfg.window_shift >= 3'(LQC_WINDOW_SHIFT_MIN));
    assume (word_i.cfg.window_shift <= 3'(LQC_WINDOW_SHIFT_MAX));
  end

  // Index of the first word of the open window, and the words in it, as seen at the output
  logic open_q;
  bit_index_t start_q;
  logic [WORD_COUNT_W:0] words_q;
  logic fresh;

  assign fresh = !open_q || sums.restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      start_q <= '0;
      words_q <= '0;
    end else if (soft_rst_i) begin
      open_q <= 1'b0;
    end else if (sums.valid) begin
      open_q  <= !sums.close;
      start_q <= fresh ? sums.index : start_q;
      words_q <= fresh ? (WORD_COUNT_W + 1)'(1) : words_q + 1'b1;
    end
  end

  // A word starts a window exactly when the previous word closed one or it is a switch word
  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid)
                   || sums.first == (fresh ? sums.index : start_q));

  // A window closes at exactly W words unless a switch shrinks W or restarts it
  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid && sums.close)
                   || (fresh ? (WORD_COUNT_W + 1)'(1) : words_q + 1'b1)
                      >= ((WORD_COUNT_W + 1)'(1) << sums.cfg.window_shift));
  assert property (@(posedge clk_i) !(rst_ni && open_q)
                   || words_q < (WORD_COUNT_W + 1)'(2 ** LQC_WINDOW_SHIFT_MAX));
  assert property (@(posedge clk_i) !rst_ni
                   || dut.count_q < WORD_COUNT_W'(2 ** LQC_WINDOW_SHIFT_MAX));

  // A word outside TRACK and HOLD, or one with lost set, marks its window
  assert property (@(posedge clk_i) !(rst_ni && sums.valid && (!locked(sums.lock_state)
                                      || sums.lost)) || sums.acquiring);

  // A window that a defect mark touched stays marked up to its closing word
  logic defect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defect_q <= 1'b0;
    end else if (soft_rst_i) begin
      defect_q <= 1'b0;
    end else if (sums.valid) begin
      defect_q <= sums.defect && !sums.close;
    end
  end

  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid && !fresh && defect_q)
                   || sums.defect);

  // Burst of every word against the word before, written again in 32-bit arithmetic, and the
  // burst words of a window counted up to 7. The squares defeat abc pdr, so this part runs
  // only in the bounded job lqc_burst.
`ifdef LQC_BURST
  typedef struct packed {
    logic valid;
    logic [31:0] s2;
    logic [31:0] lanes;
    logic [31:0] bound;
  } pair_ref_t;

  pair_ref_t ref_in, ref_q1, ref_q2;
  logic [31:0] before_s2_q, before_lanes_q;
  logic [2:0] bursts_q;
  logic burst_ref;

  always_comb begin
    logic [31:0] magnitude;
    ref_in = '0;
    ref_in.valid = word_i.valid;
    for (int lane = 0; lane < LANES; lane++) begin
      magnitude = 32'($signed(word_i.error[lane]) < 0 ? -$signed(word_i.error[lane])
                                                      : $signed(word_i.error[lane]));
      if (magnitude > 32'(ERROR_CLIP)) magnitude = 32'(ERROR_CLIP);
      if (word_i.used[lane]) begin
        ref_in.s2 = ref_in.s2 + magnitude * magnitude;
        ref_in.lanes = ref_in.lanes + 1;
      end
    end
    ref_in.bound = 32'(word_i.cfg.msq_limit)
        * (word_i.viterbi ? 32'(BURST_SCALE_VITERBI) : 32'(BURST_SCALE_THRESHOLD));
  end

  assign burst_ref = ref_q2.s2 + before_s2_q > ref_q2.bound * (ref_q2.lanes + before_lanes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q1 <= '0;
      ref_q2 <= '0;
      before_s2_q <= '0;
      before_lanes_q <= '0;
      bursts_q <= '0;
    end else if (soft_rst_i) begin
      ref_q1 <= '0;
      ref_q2 <= '0;
      before_s2_q <= '0;
      before_lanes_q <= '0;
      bursts_q <= '0;
    end else begin
      ref_q1 <= ref_in;
      ref_q2 <= ref_q1;
      if (sums.valid) begin
        before_s2_q <= ref_q2.s2;
        before_lanes_q <= ref_q2.lanes;
        bursts_q <= sums.close ? '0 : sums.bursts;
      end
    end
  end

  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid)
                   || sums.burst == burst_ref);
  assert property (@(posedge clk_i) !(rst_ni && !soft_rst_i && sums.valid)
                   || sums.bursts == ((fresh ? 3'd0 : bursts_q) == 3'd7 ? 3'd7
                                      : (fresh ? 3'd0 : bursts_q) + 3'(burst_ref)));

`endif

  // Lanes of a window never exceed four per word
  assert property (@(posedge clk_i) !(rst_ni && sums.valid)
                   || sums.lanes <= LANE_COUNT_W'(LANES * 2 ** LQC_WINDOW_SHIFT_MAX));

endmodule
