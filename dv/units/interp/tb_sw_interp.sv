// File-driven testbench of sw_interp

module tb_sw_interp;

  import sw_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl;
  mode_cfg_t cfg_active;
  mode_cfg_t cfg_pending;
  sample_word_t sample;
  nco_ctrl_t nco_ctrl;
  switch_req_t switch_req;
  logic switch_ack;
  logic fe_switch;
  bit_word_t bit_word;
  bit_index_t nco_index;
  logic [NCO_W-1:0] period;
  logic clamp;

  always #5 clk = !clk;

  sw_interp dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .sample_i     (sample),
      .nco_ctrl_i   (nco_ctrl),
      .switch_req_i (switch_req),
      .switch_ack_o (switch_ack),
      .fe_switch_o  (fe_switch),
      .bit_word_o   (bit_word),
      .nco_index_o  (nco_index),
      .period_o     (period),
      .clamp_o      (clamp)
  );

  `include "sw_unit_tb.svh"

  int words = 0;

  // Stimulus line: rst_n soft valid sample0 .. sample3 freq_valid freq kick_valid kick load
  // switch_now act_period act_target pend_period pend_target req_valid req_index req_mode fresh
  task automatic apply();
    rst_n = stim[0][0];
    soft_rst = stim[1][0];
    sample.valid = stim[2][0];
    for (int lane = 0; lane < LANES; lane++) begin
      sample.sample[lane] = stim[3+lane][9:0];
      sample.fresh[lane]  = stim[20][lane];
    end
    nco_ctrl.freq_valid = stim[7][0];
    nco_ctrl.freq = stim[8][20:0];
    nco_ctrl.kick_valid = stim[9][0];
    nco_ctrl.kick = stim[10][21:0];
    mode_ctrl = '0;
    mode_ctrl.load_active = stim[11][0];
    mode_ctrl.switch_now = stim[12][0];
    cfg_active = '0;
    cfg_active.nco.period = stim[13][23:0];
    cfg_active.detect.target = target_e'(stim[14][0]);
    cfg_pending = '0;
    cfg_pending.nco.period = stim[15][23:0];
    cfg_pending.detect.target = target_e'(stim[16][0]);
    switch_req.valid = stim[17][0];
    switch_req.index = stim[18][15:0];
    switch_req.mode = stim[19][1:0];
  endtask

  // Expected line: valid index sample0 .. sample3 tag_active tag_lane tag_mode nco_index
  // switch_ack fe_switch clamp period
  task automatic compare();
    check("valid", 32'(bit_word.valid), 32'(expected[0][0]));
    if (expected[0][0]) begin
      words++;
      check("index", 32'(bit_word.index), 32'(expected[1][15:0]));
      for (int lane = 0; lane < LANES; lane++) begin
        check($sformatf("sample[%0d]", lane), 32'($unsigned(bit_word.sample[lane])),
              32'(expected[2+lane][9:0]));
      end
      check("tag.active", 32'(bit_word.tag.active), 32'(expected[6][0]));
      check("tag.lane", 32'(bit_word.tag.lane), 32'(expected[7][1:0]));
      check("tag.mode", 32'(bit_word.tag.mode), 32'(expected[8][1:0]));
      check("defect", 32'(bit_word.defect), 32'(0));
      check("fresh", 32'(bit_word.fresh), 32'(expected[14][3:0]));
    end else begin
      check("idle word", 32'(|bit_word), 32'(0));
    end
    check("nco_index", 32'(nco_index), 32'(expected[9][15:0]));
    check("switch_ack", 32'(switch_ack), 32'(expected[10][0]));
    check("fe_switch", 32'(fe_switch), 32'(expected[11][0]));
    check("clamp", 32'(clamp), 32'(expected[12][0]));
    check("period", 32'(period), 32'(expected[13][23:0]));
  endtask

  initial begin
    open_vectors("interp", 2_000_000, 21, 15);

    apply();
    @(posedge clk);

    while (read_vectors()) begin
      #1;
      apply();
      #1;
      compare();
      line++;
      @(posedge clk);
    end

    if (words == 0) begin
      errors++;
      $display("no output words");
    end
    $display("%0d clocks, %0d bit words checked", line, words);
    report();
  end

endmodule
