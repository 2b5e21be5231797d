// Capture buffer at 8 words: the RAM port is never shared, busy window reads are refused and a
// completed capture wrote exactly 8 - PRE_COUNT words from its trigger

module qmon_capture_prop
  import sw_pkg::*;
  import sw_qmon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] tap_i,
    input logic [1:0] trigger_i,
    input logic [2:0] pre_count_i,
    input cap_cmd_t cmd_i,
    input adc_word_t adc_i,
    input sample_word_t fe_i,
    input bit_word_t interp_i,
    input bit_word_t eq_i,
    input detect_word_t detect_i,
    input logic defect_start_i,
    input logic lock_lost_i,
    input logic slip_i,
    input logic win_setup_i,
    input logic win_access_i,
    input logic win_write_i,
    input logic [2:0] win_word_i
);

  localparam int DEPTH = 8;
  localparam int CHECK_COUNT_W = 4;

  logic win_error;
  logic [31:0] win_rdata;
  cap_state_e state;
  logic triggered;
  logic [CHECK_COUNT_W-1:0] count;
  logic capture_done;

  sw_qmon_capture #(
      .DEPTH(DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tap_i         (tap_i),
      .trigger_i     (cap_trigger_e'(trigger_i)),
      .pre_count_i   (pre_count_i),
      .cmd_i         (cmd_i),
      .adc_i         (adc_i),
      .fe_i          (fe_i),
      .interp_i      (interp_i),
      .eq_i          (eq_i),
      .detect_i      (detect_i),
      .defect_start_i(defect_start_i),
      .lock_lost_i   (lock_lost_i),
      .slip_i        (slip_i),
      .win_setup_i   (win_setup_i),
      .win_access_i  (win_access_i),
      .win_write_i   (win_write_i),
      .win_word_i    (win_word_i),
      .win_error_o   (win_error),
      .win_rdata_o   (win_rdata),
      .state_o       (state),
      .triggered_o   (triggered),
      .count_o       (count),
      .capture_done_o(capture_done)
  );

  // Reset in the first clock, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Words written since the trigger and the number the trigger asked for
  logic [CHECK_COUNT_W-1:0] post_writes_q;
  logic [CHECK_COUNT_W-1:0] post_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_writes_q <= '0;
      post_target_q <= '0;
    end else if (dut.trigger_take) begin
      post_writes_q <= '0;
      post_target_q <= CHECK_COUNT_W'(DEPTH) - CHECK_COUNT_W'(pre_count_i);
    end else if (dut.write_q && state == CAP_TRIGGERED) begin
      post_writes_q <= post_writes_q + 1'b1;
    end
  end

  // Properties
  assert property (@(posedge clk_i) !rst_ni || !(dut.write_q && dut.read_launch));
  assert property (@(posedge clk_i) !rst_ni || !dut.write_q || dut.capturing);
  assert property (@(posedge clk_i) !rst_ni || !(win_access_i && dut.capturing) || win_error);
  assert property (@(posedge clk_i) !rst_ni || !win_error || win_rdata == '0);
  assert property (@(posedge clk_i) !rst_ni || count <= CHECK_COUNT_W'(DEPTH));
  assert property (@(posedge clk_i) !rst_ni || !dut.last_written || dut.write_q);
  assert property (@(posedge clk_i) !rst_ni || !(dut.last_written && !dut.stop && !dut.arm)
                   || post_writes_q + 1'b1 == post_target_q);
  assert property (@(posedge clk_i) !rst_ni || !capture_done || state == CAP_DONE);
  assert property (@(posedge clk_i) !rst_ni || triggered || state != CAP_TRIGGERED);

endmodule
