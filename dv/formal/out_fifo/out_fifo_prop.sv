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

  // Reference occupancy, loss flag and tracked word, shared with the FIFO testbench. Its
  // concurrent assertions are left out under SYNTHESIS, so the properties below are the
  // ones proven.
  sw_out_fifo_track_sva #(
      .DEPTH(DEPTH)
  ) u_reference (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .dp_reset_i(dp_reset_i),
      .in_valid_i(in_valid_i),
      .in_word_i (in_word_i),
      .tvalid_i  (tvalid),
      .tready_i  (tready_i),
      .tdata_i   (tdata),
      .tuser_i   (tuser),
      .tlast_i   (tlast),
      .overflow_i(overflow),
      .track_i   (track_i)
  );

  // Stall and drop history
  logic stalled_q = 1'b0;
  logic dropped_q = 1'b0;
  out_word_t stalled_word_q;

  always_ff @(posedge clk_i) begin
    stalled_q <= rst_ni && tvalid && !tready_i;
    stalled_word_q <= out_word;
    dropped_q <= rst_ni && u_reference.drop;
  end

  // Properties
  assert property (@(posedge clk_i) !rst_ni || tvalid == (u_reference.level_q != '0));
  assert property (@(posedge clk_i) !rst_ni || !u_reference.tracking_q ||
                   u_reference.ahead_q < u_reference.level_q);
  assert property (@(posedge clk_i) !rst_ni || !(u_reference.tracking_q &&
                   u_reference.ahead_q == '0 && u_reference.pop) ||
                   out_word == u_reference.tracked_q);
  assert property (@(posedge clk_i) !(rst_ni && stalled_q) || (tvalid && out_word == stalled_word_q));
  assert property (@(posedge clk_i) !rst_ni || overflow == dropped_q);
  assert property (@(posedge clk_i) !rst_ni || tvalid || out_word == '0);
  assert property (@(posedge clk_i) rst_ni || (!tvalid && out_word == '0));

endmodule
