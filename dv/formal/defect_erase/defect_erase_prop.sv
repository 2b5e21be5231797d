// Erasure marks of the defect detector on one watched bit, with the detect words arriving
// 15 words plus 5 clocks after the condition, as at the top level

module defect_erase_prop
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input logic        clk_i,
    input logic        valid_i,
    input logic        defective_i,
    input pre_guard_t  pre_guard_i,
    input post_guard_t post_guard_i,
    input bit_index_t  watch_i,
    input lane_mask_t  erase_i
);

  localparam int DIST_W = 13;
  localparam logic [DIST_W-1:0] DIST_MAX = '1;

  // Reset in the first clock only
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q;

  // Guards and the watched bit are fixed for the run
  pre_guard_t pre_q;
  post_guard_t post_q;
  bit_index_t watch_q;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      pre_q <= pre_guard_i;
      post_q <= post_guard_i;
      watch_q <= watch_i;
    end
  end

  always_comb begin
    if (!first_q) begin
      assume (pre_guard_i == pre_q);
      assume (post_guard_i == post_q);
      assume (watch_i == watch_q);
    end
    assume (pre_guard_i <= PRE_GUARD_W'(PRE_GUARD_MAX));
    assume (post_guard_i < POST_GUARD_W'(16));
  end

  // Condition words and the detect words that follow them
  bit_index_t index_q;
  bit_index_t out_index_q;
  logic out_valid;
  logic out_data;
  defect_cond_t cond;
  detect_word_t detect_in;
  defect_state_t defect;
  detect_word_t detect_out;

  always_comb begin
    cond.valid = valid_i;
    cond.index = index_q;
    cond.defective = defective_i;
    cond.pre_guard = pre_guard_i;
    cond.post_guard = post_guard_i;
  end

  sw_word_delay #(
      .WORDS (MARK_WORDS),
      .CLOCKS(MARK_CLOCKS),
      .WIDTH (1)
  ) u_path (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .soft_rst_i (1'b0),
      .in_valid_i (valid_i),
      .in_data_i  (1'b0),
      .out_valid_o(out_valid),
      .out_data_o (out_data)
  );

  always_comb begin
    detect_in = '0;
    detect_in.valid = out_valid;
    detect_in.index = out_index_q;
    detect_in.erase = erase_i;
  end

  sw_defect_mark dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(1'b0),
      .cond_i    (cond),
      .detect_i  (detect_in),
      .defect_o  (defect),
      .detect_o  (detect_out)
  );

  // Expected erasure of the watched bit. fwd: inside a defective word or within the
  // post-guard after the last defective bit. pre: a later defect starts at most pre bits
  // after it.
  logic [DIST_W-1:0] since_q;
  logic was_defective_q;
  logic fwd_q;
  logic pre_q_hit;
  logic [LANE_W-1:0] watch_lane;
  logic watch_in_word;
  bit_index_t start_gap;

  assign watch_lane = LANE_W'(watch_q - index_q);
  assign watch_in_word = (watch_q - index_q) < bit_index_t'(LANES);
  assign start_gap = index_q - watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      index_q <= '0;
      out_index_q <= '0;
      since_q <= DIST_MAX;
      was_defective_q <= 1'b0;
      fwd_q <= 1'b0;
      pre_q_hit <= 1'b0;
    end else begin
      if (out_valid) out_index_q <= out_index_q + bit_index_t'(LANES);
      if (valid_i) begin
        index_q <= index_q + bit_index_t'(LANES);
        was_defective_q <= defective_i;
        if (defective_i) since_q <= '0;
        else if (since_q <= DIST_MAX - DIST_W'(LANES)) since_q <= since_q + DIST_W'(LANES);
        else since_q <= DIST_MAX;
        if (watch_in_word) begin
          fwd_q <= defective_i ||
              (since_q != DIST_MAX && since_q + DIST_W'(watch_lane) + 1'b1 <= DIST_W'(post_q));
          pre_q_hit <= 1'b0;
        end else if (defective_i && !was_defective_q && start_gap != '0 &&
                     start_gap <= bit_index_t'(pre_q)) begin
          pre_q_hit <= 1'b1;
        end
      end
    end
  end

  // The watched bit at the output of the marking stage
  logic out_watch_q;
  logic [LANE_W-1:0] out_lane_q;
  lane_mask_t erase_in_q;

  always_ff @(posedge clk_i) begin
    out_watch_q <= rst_n && out_valid && (watch_q - out_index_q) < bit_index_t'(LANES);
    out_lane_q <= LANE_W'(watch_q - out_index_q);
    erase_in_q <= erase_i;
  end

  always_comb begin
    if (rst_n && out_watch_q) begin
      assert (detect_out.valid);
      assert (detect_out.erase[out_lane_q] == (erase_in_q[out_lane_q] || fwd_q || pre_q_hit));
    end
  end

endmodule
