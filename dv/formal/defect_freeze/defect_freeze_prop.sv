// Freeze of the defect detector against an independent count of clean words, post-guard
// free per word up to 63 bits

module defect_freeze_prop
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input logic         clk_i,
    input logic         soft_rst_i,
    input logic         valid_i,
    input logic         defective_i,
    input pre_guard_t   pre_guard_i,
    input post_guard_t  post_guard_i,
    input detect_word_t detect_i
);

  localparam int CLEAN_W = 5;
  localparam int GUARD_LIMIT = 64;
  localparam logic [CLEAN_W-1:0] CLEAN_MAX = '1;

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  defect_cond_t cond;
  defect_state_t defect;
  detect_word_t detect;
  bit_index_t index_q;

  always_comb begin
    cond.valid = valid_i;
    cond.index = index_q;
    cond.defective = defective_i;
    cond.pre_guard = pre_guard_i;
    cond.post_guard = post_guard_i;
  end

  sw_defect_mark dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(soft_rst_i),
      .cond_i    (cond),
      .detect_i  (detect_i),
      .defect_o  (defect),
      .detect_o  (detect)
  );

  // Clean words since the last defective one, and the guard owed at that defect's stop:
  // its own G or what is left of the previous stop's guard after the words since
  logic seen_q;
  logic [CLEAN_W-1:0] clean_q;
  logic [CLEAN_W-1:0] since_stop_q;
  post_guard_t guard_q;
  logic [CLEAN_W+1:0] guard_spent;
  logic [CLEAN_W+1:0] guard_left;
  logic was_defective_q;

  assign guard_spent = {since_stop_q, 2'b00};
  assign guard_left = ((CLEAN_W + 2)'(guard_q) > guard_spent) ?
      (CLEAN_W + 2)'(guard_q) - guard_spent : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) begin
      index_q <= '0;
      seen_q <= 1'b0;
      clean_q <= '0;
      since_stop_q <= CLEAN_MAX;
      guard_q <= '0;
      was_defective_q <= 1'b0;
    end else if (valid_i) begin
      index_q <= index_q + bit_index_t'(LANES);
      if (since_stop_q != CLEAN_MAX) since_stop_q <= since_stop_q + 1'b1;
      if (defective_i) begin
        seen_q  <= 1'b1;
        clean_q <= '0;
      end else begin
        if (was_defective_q) begin
          since_stop_q <= CLEAN_W'(1);
          guard_q <= (guard_left > (CLEAN_W + 2)'(post_guard_i)) ?
              POST_GUARD_W'(guard_left) : post_guard_i;
        end
        if (clean_q != CLEAN_MAX) clean_q <= clean_q + 1'b1;
      end
      was_defective_q <= defective_i;
    end
  end

  // Small post-guards keep the proof unbounded and fast
  always_comb begin
    assume (post_guard_i < POST_GUARD_W'(GUARD_LIMIT));
  end

  always_comb begin
    if (rst_n && start_q == 2'd2) begin
      // freeze is high after every defective word
      assert (!(seen_q && clean_q == '0) || defect.freeze);
      // after the j-th clean word it is high exactly while guard bits remain
      assert (!(seen_q && clean_q != '0) ||
              defect.freeze == ((CLEAN_W + 2)'(clean_q - 1'b1) * 4 < (CLEAN_W + 2)'(guard_q)));
      // with no defect since reset it is low
      assert (seen_q || !defect.freeze);
      // an active defect always freezes
      assert (!defect.active || defect.freeze);
    end
  end

endmodule
