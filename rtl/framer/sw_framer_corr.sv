// Sync correlators and the acquisition run detector, one of each per lane.
// Lane j compares the last L transitions ending at its own bit with the pattern, so a
// sync is seen in the word where its last transition arrives. The first stage forms the
// masked difference and the second counts it, which keeps the popcount out of the
// shifter path. The run detector measures the two runs before each transition and
// matches the sync's long run pair within a tolerance in length.

`include "sw_assert.svh"

module sw_framer_corr
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  sync_cfg_t   copy_i,
    input  sync_cfg_t   pending_i,
    input  trans_word_t word_i,
    output corr_word_t  word_o
);

  localparam int HIST_W = SYNC_MAX;
  localparam int DIST_W = $clog2(SYNC_MAX + 1);

  // Sync fields aligned so that pattern bit L-1 sits at bit 31 of the window
  typedef struct packed {
    logic [31:0] pattern;
    logic [31:0] care;
    logic [5:0]  length;
    logic [3:0]  tolerance;
    logic [4:0]  run_a;
    logic [4:0]  run_b;
    logic [1:0]  run_tol;
    logic [5:0]  run_offset;
  } aligned_t;

  function automatic aligned_t align(sync_cfg_t cfg);
    aligned_t result;
    logic [5:0] length;
    logic [31:0] keep;
    length = (cfg.sync_len > 6'd32) ? 6'd32 : cfg.sync_len;
    keep = (length == 6'd32) ? '1 : ((32'd1 << length) - 32'd1);
    result.care = (cfg.mask & keep) << (6'd32 - length);
    result.pattern = (cfg.pattern & cfg.mask & keep) << (6'd32 - length);
    result.length = length;
    result.tolerance = cfg.tolerance;
    result.run_a = cfg.acq_run_a;
    result.run_b = cfg.acq_run_b;
    result.run_tol = cfg.acq_run_tol;
    result.run_offset = cfg.acq_run_offset;
    return result;
  endfunction

  // |run - target| <= tol
  function automatic logic run_near(logic [RUN_W-1:0] run, logic [4:0] target, logic [1:0] tol);
    logic [RUN_W:0] low;
    logic [RUN_W:0] high;
    low  = (RUN_W + 1)'(run) + (RUN_W + 1)'(tol);
    high = (RUN_W + 1)'(target) + (RUN_W + 1)'(tol);
    return (low >= (RUN_W + 1)'(target)) && ((RUN_W + 1)'(run) <= high);
  endfunction

  aligned_t copy_aligned;
  aligned_t pending_aligned;
  aligned_t [LANES-1:0] lane_cfg;

  logic [HIST_W-1:0] hist_q;
  logic [DIST_W-1:0] seen_q;
  logic [LANES-1:0][5:0] filled;
  logic [HIST_W+LANES-1:0] recent;

  // First pipeline stage
  typedef struct packed {
    trans_word_t                 word;
    logic [LANES-1:0][31:0]      diff;
    logic [LANES-1:0]            off;
    logic [LANES-1:0][3:0]       tolerance;
    bit_index_t [LANES-1:0]      start;
    lane_mask_t                  run_on;
    lane_mask_t                  run_hit;
    bit_index_t [LANES-1:0]      run_from;
    logic [LANES-1:0][LEN_W-1:0] length;
  } stage_t;

  stage_t stage_q;
  stage_t stage_d;

  corr_word_t out_q;
  lane_mask_t match;

  // Run detector
  logic [RUN_W-1:0] run_cur_q;
  logic [RUN_W-1:0] run_prev_q;
  logic [RUN_W-1:0] run_cur_next;
  logic [RUN_W-1:0] run_prev_next;
  lane_mask_t run_hit;
  bit_index_t [LANES-1:0] run_from;

  assign copy_aligned = align(copy_i);
  assign pending_aligned = align(pending_i);

  // Lane fields, pending from bit B on in the tagged word
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (word_i.tag.active && (LANE_W'(lane) >= word_i.tag.lane)) begin
        lane_cfg[lane] = pending_aligned;
      end else begin
        lane_cfg[lane] = copy_aligned;
      end
    end
  end

  // Transition history, oldest at bit 0
  assign recent = {word_i.trans, hist_q};

  // Transitions seen since the flush, saturating at the longest sync
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
      seen_q <= '0;
    end else if (flush_i) begin
      hist_q <= '0;
      seen_q <= '0;
    end else if (word_i.valid) begin
      hist_q <= recent[HIST_W+LANES-1:LANES];
      seen_q <= (seen_q > DIST_W'(SYNC_MAX - LANES)) ? DIST_W'(SYNC_MAX) : seen_q + DIST_W'(LANES);
    end
  end

  // Transitions available to each lane's window
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      filled[lane] = 6'(seen_q) + 6'(lane + 1);
    end
  end

  // Run lengths, lane by lane
  always_comb begin
    logic [RUN_W-1:0] cur;
    logic [RUN_W-1:0] prev;
    cur  = run_cur_q;
    prev = run_prev_q;
    for (int lane = 0; lane < LANES; lane++) begin
      run_hit[lane] = 1'b0;
      run_from[lane] = word_i.index + INDEX_W'(lane) - INDEX_W'(cur) -
          INDEX_W'(lane_cfg[lane].run_offset);
      if (word_i.trans[lane]) begin
        run_hit[lane] = (lane_cfg[lane].run_a != '0) &&
            run_near(prev, lane_cfg[lane].run_a, lane_cfg[lane].run_tol) &&
            run_near(cur, lane_cfg[lane].run_b, lane_cfg[lane].run_tol);
        prev = cur;
        cur  = RUN_W'(1);
      end else if (cur != RUN_W'(RUN_SAT)) begin
        cur = cur + 1'b1;
      end
    end
    run_cur_next  = cur;
    run_prev_next = prev;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cur_q  <= RUN_W'(RUN_SAT);
      run_prev_q <= RUN_W'(RUN_SAT);
    end else if (flush_i) begin
      run_cur_q  <= RUN_W'(RUN_SAT);
      run_prev_q <= RUN_W'(RUN_SAT);
    end else if (word_i.valid) begin
      run_cur_q  <= run_cur_next;
      run_prev_q <= run_prev_next;
    end
  end

  // Stage 1: masked difference
  always_comb begin
    stage_d.word = word_i;
    for (int lane = 0; lane < LANES; lane++) begin
      stage_d.diff[lane] = (recent[lane+1+:32] ^ lane_cfg[lane].pattern) & lane_cfg[lane].care;
      stage_d.off[lane] = (lane_cfg[lane].length == 6'd0) || (filled[lane] < lane_cfg[lane].length);
      stage_d.tolerance[lane] = lane_cfg[lane].tolerance;
      stage_d.start[lane] = word_i.index + INDEX_W'(lane) + INDEX_W'(1) -
          INDEX_W'(lane_cfg[lane].length);
      stage_d.run_on[lane] = (lane_cfg[lane].run_a != '0);
      stage_d.run_hit[lane] = word_i.valid && run_hit[lane];
      stage_d.run_from[lane] = run_from[lane];
      stage_d.length[lane] = lane_cfg[lane].length;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else if (flush_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  // Stage 2: distance and compare
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      match[lane] = !stage_q.off[lane] &&
          (DIST_W'($countones(stage_q.diff[lane])) <= DIST_W'(stage_q.tolerance[lane]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (flush_i) begin
      out_q <= '0;
    end else begin
      out_q.valid <= stage_q.word.valid;
      out_q.index <= stage_q.word.index;
      out_q.trans <= stage_q.word.trans;
      out_q.erase <= stage_q.word.erase;
      out_q.tag   <= stage_q.word.tag;
      out_q.kind  <= stage_q.word.kind;
      out_q.match <= stage_q.word.valid ? match : '0;
      out_q.start <= stage_q.start;
      out_q.length <= stage_q.length;
      out_q.run_on <= stage_q.run_on;
      out_q.run_match <= stage_q.word.valid ? stage_q.run_hit : '0;
      out_q.run_start <= stage_q.run_from;
    end
  end

  assign word_o = out_q;

  `SW_ASSERT_KNOWN(CorrValidKnown_A, word_o.valid)
  `SW_ASSERT(MatchOnlyOnValid_A, word_o.valid || (word_o.match == '0))
  `SW_ASSERT(RunMatchOnlyOnValid_A, word_o.valid || (word_o.run_match == '0))
  `SW_ASSERT(RunMatchOnlyWhenOn_A, (word_o.run_match & ~word_o.run_on) == '0)

endmodule
