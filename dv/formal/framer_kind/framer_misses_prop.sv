// Miss count of the framing state in holding words. A holding word while framed keeps the
// count, unless it accepts a held sync at d = 0, which clears it like any accepted sync.
// With SHORT_FRAMES the frames are short enough for the cover run to reach that case
// after a missed sync, and a sync inserted in a holding word right after tracking words.

module framer_misses_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic                   valid_i,
    input word_kind_e             kind_i,
    input lane_mask_t             match_i,
    input logic       [LEN_W-1:0] length_i,
    input frame_cfg_t             frame_i
);

  `include "framer_ctrl_alone.svh"

  always_comb begin
    assume (kind_i != word_kind_e'(2'd3));
`ifdef SHORT_FRAMES
    assume (frame_i.frame_len >= 16'd16 && frame_i.frame_len <= 16'd24);
    assume (frame_i.window <= 8'd2);
    assume (frame_i.miss_limit == 4'd3);
`endif
  end

  // The word before this clock's pulses, and the miss count before it
  logic holding_q;
  logic tracked_before_q;
  logic tracking_q;
  logic [MISS_W-1:0] misses_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holding_q <= 1'b0;
      tracked_before_q <= 1'b0;
      tracking_q <= 1'b0;
      misses_before_q <= '0;
    end else begin
      holding_q <= valid_i && kind_i == WORD_HOLD && framed && !flush_i;
      if (valid_i) tracking_q <= kind_i == WORD_TRACK;
      if (valid_i) tracked_before_q <= tracking_q;
      misses_before_q <= u_ctrl.state_q.misses;
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      assert (!holding_q || u_ctrl.state_q.misses == (found ? '0 : misses_before_q));
      cover (holding_q && found && misses_before_q != '0);
      cover (holding_q && inserted && tracked_before_q);
    end
  end

endmodule
