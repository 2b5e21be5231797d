// Erasure marks of the defect detector on one watched bit, on a mark line cut down to
// 4 words and 2 clocks, with the detect words arriving exactly that much after the
// condition, as at the top level. The watched bit is picked by a free input, and
// everything about it is counted in words from that pick. The pre-guard is free per word.
// A run either keeps the post-guard fixed and checks the erasure exactly, or lets it
// change on any word and checks that the guard of a defect picked by a second free input
// is erased whatever the later defects and guards are.

module defect_erase_prop
  import sw_pkg::*;
  import sw_defect_pkg::*;
(
    input logic                     clk_i,
    input logic                     valid_i,
    input logic                     defective_i,
    input pre_guard_t               pre_guard_i,
    input post_guard_t              post_guard_i,
    input logic                     pick_i,
    input logic                     fixed_i,
    input logic                     watch_i,
    input logic        [LANE_W-1:0] lane_i,
    input lane_mask_t               erase_i
);

  localparam int WORDS = 4;
  localparam int CLOCKS = 2;
  localparam int PRE_LIMIT = LANES * WORDS;
  localparam int AFTER_W = 5;
  localparam int SINCE_W = 7;
  localparam int FLIGHT_W = 6;
  localparam logic [AFTER_W-1:0] AFTER_MAX = '1;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  // Reset in the first clock only
  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  assign rst_n = !first_q;

  // The watched lane is fixed for the run, and so is the post-guard of a fixed run
  post_guard_t post_q;
  logic fixed_q;
  logic [LANE_W-1:0] lane_q;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      post_q  <= post_guard_i;
      fixed_q <= fixed_i;
      lane_q  <= lane_i;
    end
  end

  always_comb begin
    if (!first_q) begin
      if (fixed_q) assume (post_guard_i == post_q);
      assume (lane_i == lane_q);
    end
    assume (pre_guard_i <= PRE_GUARD_W'(PRE_LIMIT));
    assume (post_guard_i < POST_GUARD_W'(64));
  end

  // Condition words and the detect words that follow them
  logic out_valid;
  logic out_data;
  defect_cond_t cond;
  detect_word_t detect_in;
  defect_state_t defect;
  detect_word_t detect_out;

  always_comb begin
    cond = '0;
    cond.valid = valid_i;
    cond.defective = defective_i;
    cond.pre_guard = pre_guard_i;
    cond.post_guard = post_guard_i;
  end

  sw_word_delay #(
      .WORDS (WORDS),
      .CLOCKS(CLOCKS),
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
    detect_in.erase = erase_i;
  end

  sw_defect_mark #(
      .LINE_WORDS (WORDS),
      .LINE_CLOCKS(CLOCKS)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .soft_rst_i(1'b0),
      .cond_i    (cond),
      .detect_i  (detect_in),
      .defect_o  (defect),
      .detect_o  (detect_out)
  );

  // Words in the path, so the watched word is known when it leaves
  logic [FLIGHT_W-1:0] flight_q;
  logic [FLIGHT_W-1:0] ahead_q;
  logic picked_q;
  logic left_q;
  logic pick;
  logic [AFTER_W-1:0] after_q;
  logic [SINCE_W-1:0] since_q;
  logic was_defective_q;
  logic fwd_q;
  logic pre_hit_q;
  logic leaves;
  logic stop;
  logic watch;
  logic watched_q;
  post_guard_t watch_guard_q;
  logic [SINCE_W-1:0] watch_since_q;
  logic [SINCE_W-1:0] watch_since;
  logic owed_q;
  logic defective_q;

  assign pick   = valid_i && pick_i && !picked_q;
  assign leaves = out_valid && picked_q && !left_q && ahead_q == '0;

  // The watched defect is picked on its stop word, the first clean word after it, and
  // owes the bits from that word's lane 0 up to its own post-guard
  assign stop = valid_i && !defective_i && was_defective_q;
  assign watch = stop && watch_i && !watched_q && !picked_q;
  assign watch_since = watch ? '0 : watch_since_q;

  // Expected erasure. fwd: the watched bit is defective or within the post-guard after the
  // last defective bit. pre: a later defect starts at most pre bits after it.
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      flight_q <= '0;
      ahead_q <= '0;
      picked_q <= 1'b0;
      left_q <= 1'b0;
      after_q <= '0;
      since_q <= SINCE_MAX;
      was_defective_q <= 1'b0;
      fwd_q <= 1'b0;
      pre_hit_q <= 1'b0;
      watched_q <= 1'b0;
      watch_guard_q <= '0;
      watch_since_q <= SINCE_MAX;
      owed_q <= 1'b0;
      defective_q <= 1'b0;
    end else begin
      if (watch) begin
        watched_q <= 1'b1;
        watch_guard_q <= post_guard_i;
      end
      if (valid_i && (watch || watched_q)) begin
        if (watch_since <= SINCE_MAX - SINCE_W'(LANES)) watch_since_q <= watch_since + SINCE_W'(LANES);
        else watch_since_q <= SINCE_MAX;
      end
      flight_q <= flight_q + FLIGHT_W'(valid_i) - FLIGHT_W'(out_valid);
      if (leaves) left_q <= 1'b1;
      if (pick) begin
        picked_q <= 1'b1;
        ahead_q <= flight_q - FLIGHT_W'(out_valid);
        after_q <= '0;
        fwd_q <= defective_i ||
            (since_q != SINCE_MAX &&
             8'(since_q) + 8'(lane_q) + 8'd1 <= 8'(post_q));
        pre_hit_q <= 1'b0;
        defective_q <= defective_i;
        owed_q <= (watch || watched_q) && watch_since != SINCE_MAX &&
            8'(watch_since) + 8'(lane_q) + 8'd1 <= 8'(watch ? post_guard_i : watch_guard_q);
      end else if (picked_q) begin
        if (out_valid && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
        if (valid_i) begin
          if (after_q != AFTER_MAX) after_q <= after_q + 1'b1;
          if (defective_i && !was_defective_q && after_q != AFTER_MAX &&
              (8'(after_q) + 8'd1) * 8'(LANES) - 8'(lane_q) <= 8'(pre_guard_i)) begin
            pre_hit_q <= 1'b1;
          end
        end
      end
      if (valid_i) begin
        was_defective_q <= defective_i;
        if (defective_i) since_q <= '0;
        else if (since_q <= SINCE_MAX - SINCE_W'(LANES)) since_q <= since_q + SINCE_W'(LANES);
        else since_q <= SINCE_MAX;
      end
    end
  end

  // The watched bit at the output of the marking stage, one clock after it leaves the path
  logic check_q;
  logic erase_in_q;

  always_ff @(posedge clk_i) begin
    check_q <= rst_n && leaves;
    erase_in_q <= erase_i[lane_q];
  end

  always_comb begin
    if (rst_n && check_q) begin
      assert (detect_out.valid);
      if (fixed_q) assert (detect_out.erase[lane_q] == (erase_in_q || fwd_q || pre_hit_q));
      assert (!(erase_in_q || defective_q || pre_hit_q || owed_q) || detect_out.erase[lane_q]);
    end
  end

endmodule
