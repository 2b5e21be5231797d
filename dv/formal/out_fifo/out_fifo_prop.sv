// Output FIFO loses, duplicates and reorders no accepted word and holds a stalled beat

module out_fifo_prop
  import sw_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      dp_reset_i,
    input logic      in_valid_i,
    input out_word_t in_word_i,
    input logic      tready_i,
    input logic      track_i
);

  localparam int DEPTH = 4;
  localparam int LEVEL_W = 3;

  logic                        tvalid;
  logic      [AXIS_DATA_W-1:0] tdata;
  logic      [AXIS_USER_W-1:0] tuser;
  logic                        tlast;
  logic                        overflow;
  out_word_t                   out_word;

  sw_out_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_reset_i     (dp_reset_i),
      .in_valid_i     (in_valid_i),
      .in_word_i      (in_word_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .overflow_o     (overflow)
  );

  assign out_word = {tlast, tuser, tdata};

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Reference occupancy and loss flag
  logic [LEVEL_W-1:0] level_q;
  logic lost_q;
  logic accept;
  logic drop;
  logic pop;
  out_word_t expected_store;

  assign pop = tvalid && tready_i;
  assign accept = in_valid_i && !dp_reset_i && level_q < DEPTH;
  assign drop = in_valid_i && !dp_reset_i && level_q == DEPTH;

  always_comb begin
    expected_store = in_word_i;
    expected_store.user.discontinuity = in_word_i.user.discontinuity | lost_q;
  end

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
        tracked_q <= expected_store;
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Stall and drop history
  logic stalled_q = 1'b0;
  logic dropped_q = 1'b0;
  out_word_t stalled_word_q;

  always_ff @(posedge clk_i) begin
    stalled_q <= rst_ni && tvalid && !tready_i;
    stalled_word_q <= out_word;
    dropped_q <= rst_ni && drop;
  end

  // Properties
  assert property (@(posedge clk_i) !rst_ni || tvalid == (level_q != '0));
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < level_q);
  assert property (@(posedge clk_i) !rst_ni || !(tracking_q && ahead_q == '0 && pop)
                   || out_word == tracked_q);
  assert property (@(posedge clk_i) !(rst_ni && stalled_q) || (tvalid && out_word == stalled_word_q));
  assert property (@(posedge clk_i) !rst_ni || overflow == dropped_q);
  assert property (@(posedge clk_i) !rst_ni || tvalid || out_word == '0);
  assert property (@(posedge clk_i) rst_ni || (!tvalid && out_word == '0));

endmodule
