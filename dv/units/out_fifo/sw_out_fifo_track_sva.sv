// Tracked-word reference and checker for the output FIFO, shared with its formal harness

module sw_out_fifo_track_sva
  import sw_pkg::*;
#(
    parameter int DEPTH = OUT_FIFO_DEPTH
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        dp_reset_i,
    input logic                        in_valid_i,
    input out_word_t                   in_word_i,
    input logic                        tvalid_i,
    input logic                        tready_i,
    input logic      [AXIS_DATA_W-1:0] tdata_i,
    input logic      [AXIS_USER_W-1:0] tuser_i,
    input logic                        tlast_i,
    input logic                        overflow_i,
    input logic                        track_i
);

  `include "sw_assert.svh"

  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  logic [LEVEL_W-1:0] level_q;
  logic lost_q;
  logic accept;
  logic drop;
  logic pop;
  out_word_t stored;
  out_word_t out_word;

  assign out_word = {tlast_i, tuser_i, tdata_i};
  assign pop = tvalid_i && tready_i;
  assign accept = in_valid_i && !dp_reset_i && level_q < LEVEL_W'(DEPTH);
  assign drop = in_valid_i && !dp_reset_i && level_q == LEVEL_W'(DEPTH);

  always_comb begin
    stored = in_word_i;
    stored.user.discontinuity = in_word_i.user.discontinuity | lost_q;
  end

  // Reference occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      lost_q  <= 1'b0;
    end else begin
      level_q <= level_q + LEVEL_W'(accept) - LEVEL_W'(pop);
      if (dp_reset_i || drop) begin
        lost_q <= 1'b1;
      end else if (accept) begin
        lost_q <= 1'b0;
      end
    end
  end

  // Tracked word
  logic tracking_q;
  logic [LEVEL_W-1:0] ahead_q;
  out_word_t tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_q <= '0;
    end else if (!tracking_q) begin
      if (accept && track_i) begin
        tracking_q <= 1'b1;
        ahead_q <= level_q - LEVEL_W'(pop);
        tracked_q <= stored;
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  `SW_ASSERT(ValidMatchesLevel_A, tvalid_i == (level_q != '0))
  `SW_ASSERT(TrackedStillQueued_A, tracking_q |-> ahead_q < level_q)
  `SW_ASSERT(TrackedLeavesUnchanged_A, tracking_q && ahead_q == '0 && pop |-> out_word == tracked_q)
  `SW_ASSERT(OverflowFollowsDrop_A, drop |=> overflow_i)
  `SW_ASSERT(StallHolds_A, tvalid_i && !tready_i |=> tvalid_i && $stable(out_word))

endmodule
