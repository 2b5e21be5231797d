// Level adaptation: accumulators stay inside the threshold, levels step by one LSB and
// hold while frozen, and a load or re-init writes exactly the loaded levels

module vit_levels_prop
  import sw_pkg::*;
  import sw_vit_pkg::*;
(
    input logic                           clk_i,
    input logic                           soft_rst_i,
    input logic                           advance_i,
    input logic                           reload_i,
    input level_table_t                   reload_levels_i,
    input logic         [THRESHOLD_W-1:0] reload_threshold_i,
    input logic                           reinit_i,
    input logic                           freeze_i,
    input sample_t      [      STEPS-1:0] sample_i,
    input logic         [      STEPS-1:0] sample_ok_i,
    input logic                           decided_valid_i,
    input lane_mask_t                     decided_i
);

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  level_table_t levels;
  level_table_t home;
  detector_error_t error;

  sw_vit_levels dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .soft_rst_i        (soft_rst_i),
      .advance_i         (advance_i),
      .reload_i          (reload_i),
      .reload_levels_i   (reload_levels_i),
      .reload_threshold_i(reload_threshold_i),
      .reinit_i          (reinit_i),
      .freeze_i          (freeze_i),
      .sample_i          (sample_i),
      .sample_ok_i       (sample_ok_i),
      .decided_valid_i   (decided_valid_i),
      .decided_i         (decided_i),
      .decided_index_i   ('0),
      .levels_o          (levels),
      .home_o            (home),
      .error_o           (error)
  );

  // Previous clock
  level_table_t levels_q;
  logic plain_update_q;
  logic frozen_update_q;
  logic seen_q;
  logic reload_q;
  logic reinit_q;
  level_table_t loaded_q;

  always_ff @(posedge clk_i) begin
    levels_q <= levels;
    plain_update_q <= rst_n && !soft_rst_i && !reload_i && !reinit_i;
    frozen_update_q <= rst_n && !soft_rst_i && !reload_i && !reinit_i && (freeze_i || !advance_i);
    seen_q <= rst_n;
    reload_q <= rst_n && !soft_rst_i && reload_i;
    reinit_q <= rst_n && !soft_rst_i && !reload_i && reinit_i;
  end

  // Our own copy of the last loaded table
  always_ff @(posedge clk_i) begin
    if (!rst_n || soft_rst_i) loaded_q <= '0;
    else if (reload_i) loaded_q <= reload_levels_i;
  end

  logic acc_clear;
  always_comb begin
    acc_clear = 1'b1;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      acc_clear = acc_clear && (dut.acc_q[branch] == '0);
    end
  end

  // Accumulators strictly inside the threshold, zero while it is zero
  logic acc_ok;
  always_comb begin
    logic signed [ACC_W:0] limit;
    limit  = $signed({1'b0, ACC_W'(dut.threshold_q) << THRESHOLD_SHIFT});
    acc_ok = 1'b1;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      logic signed [ACC_W:0] acc;
      acc = $signed({dut.acc_q[branch][ACC_W-1], dut.acc_q[branch]});
      if (dut.threshold_q == '0) acc_ok = acc_ok && (acc == '0);
      else acc_ok = acc_ok && (acc < limit) && (acc > -limit);
    end
  end

  // Without a load, every level moves by one LSB at most and never wraps; frozen or idle,
  // it does not move
  logic step_ok;
  logic hold_ok;
  always_comb begin
    step_ok = 1'b1;
    hold_ok = 1'b1;
    for (int branch = 0; branch < BRANCHES; branch++) begin
      int change;
      change  = int'(levels[branch]) - int'(levels_q[branch]);
      step_ok = step_ok && (change <= 1) && (change >= -1);
      hold_ok = hold_ok && (change == 0);
    end
  end

  always_comb begin
    if (rst_n && seen_q) begin
      assert (acc_ok);
      assert (!plain_update_q || step_ok);
      assert (!frozen_update_q || hold_ok);
      // the home table is the last loaded one, and a load or re-init writes it whole
      assert (home == loaded_q);
      assert (!(reload_q || reinit_q) || (levels == loaded_q && acc_clear));
    end
  end

endmodule
