// Histogram bins with 3-bit counters: a bin changes only by its increment or a clear, never
// wraps, and no bin is asked to add more than two in one clock

module qmon_hist_prop
  import sw_pkg::*;
  import sw_qmon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input detect_word_t detect_i
);

  localparam int BIN_W = 3;

  logic [HIST_BINS-1:0][BIN_W-1:0] mark_bins;
  logic [HIST_BINS-1:0][BIN_W-1:0] space_bins;

  sw_qmon_runs #(
      .BIN_COUNT_W(BIN_W)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .detect_i    (detect_i),
      .mark_bins_o (mark_bins),
      .space_bins_o(space_bins)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Bins and clear of the clock before
  logic running_q;
  logic cleared_q;
  logic [HIST_BINS-1:0][BIN_W-1:0] mark_prev_q;
  logic [HIST_BINS-1:0][BIN_W-1:0] space_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      cleared_q <= 1'b0;
      mark_prev_q <= '0;
      space_prev_q <= '0;
    end else begin
      running_q <= 1'b1;
      cleared_q <= clear_i;
      mark_prev_q <= mark_bins;
      space_prev_q <= space_bins;
    end
  end

  for (genvar bin = 0; bin < HIST_BINS; bin++) begin : g_bin
    assert property (@(posedge clk_i) !rst_ni || dut.mark_sum[bin] <= 3'd2);
    assert property (@(posedge clk_i) !rst_ni || dut.space_sum[bin] <= 3'd2);
    assert property (@(posedge clk_i) !(rst_ni && running_q && !cleared_q)
                     || mark_bins[bin] >= mark_prev_q[bin]);
    assert property (@(posedge clk_i) !(rst_ni && running_q && !cleared_q)
                     || space_bins[bin] >= space_prev_q[bin]);
    assert property (@(posedge clk_i) !(rst_ni && running_q && cleared_q)
                     || (mark_bins[bin] == '0 && space_bins[bin] == '0));
  end

endmodule
