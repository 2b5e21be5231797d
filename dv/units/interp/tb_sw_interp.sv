// File-driven testbench of sw_interp

module tb_sw_interp;

  import sw_pkg::*;

  localparam int MaxErrors = 20;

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

  string name;
  string stim_path;
  string exp_path;
  int stim_file;
  int exp_file;
  int errors = 0;
  int lines = 0;
  int words = 0;

  // Stimulus fields
  logic in_rst_n, in_soft, in_valid, in_freq_valid, in_kick_valid, in_load, in_now;
  logic [ 9:0] in_sample[4];
  logic [20:0] in_freq;
  logic [21:0] in_kick;
  logic [23:0] in_act_period, in_pend_period;
  logic in_act_target, in_pend_target, in_req_valid;
  logic [15:0] in_req_index;
  logic [ 1:0] in_req_mode;

  // Expected fields
  logic ex_valid, ex_tag_active, ex_ack, ex_fe, ex_clamp;
  logic [15:0] ex_index, ex_nco_index;
  logic [9:0] ex_sample[4];
  logic [1:0] ex_tag_lane, ex_tag_mode;
  logic [23:0] ex_period;

  task automatic apply();
    rst_n = in_rst_n;
    soft_rst = in_soft;
    sample.valid = in_valid;
    for (int lane = 0; lane < LANES; lane++) begin
      sample.sample[lane] = in_sample[lane];
    end
    nco_ctrl.freq_valid = in_freq_valid;
    nco_ctrl.freq = in_freq;
    nco_ctrl.kick_valid = in_kick_valid;
    nco_ctrl.kick = in_kick;
    mode_ctrl = '0;
    mode_ctrl.load_active = in_load;
    mode_ctrl.switch_now = in_now;
    cfg_active = '0;
    cfg_active.nco.period = in_act_period;
    cfg_active.detect.target = target_e'(in_act_target);
    cfg_pending = '0;
    cfg_pending.nco.period = in_pend_period;
    cfg_pending.detect.target = target_e'(in_pend_target);
    switch_req.valid = in_req_valid;
    switch_req.index = in_req_index;
    switch_req.mode = in_req_mode;
  endtask

  task automatic check(string field, logic [31:0] got, logic [31:0] want);
    if (got !== want) begin
      errors++;
      if (errors <= MaxErrors) begin
        $display("line %0d: %s is %h, expected %h", lines, field, got, want);
      end
    end
  endtask

  task automatic compare();
    check("valid", 32'(bit_word.valid), 32'(ex_valid));
    if (ex_valid) begin
      words++;
      check("index", 32'(bit_word.index), 32'(ex_index));
      for (int lane = 0; lane < LANES; lane++) begin
        check($sformatf("sample[%0d]", lane), 32'($unsigned(bit_word.sample[lane])),
              32'(ex_sample[lane]));
      end
      check("tag.active", 32'(bit_word.tag.active), 32'(ex_tag_active));
      check("tag.lane", 32'(bit_word.tag.lane), 32'(ex_tag_lane));
      check("tag.mode", 32'(bit_word.tag.mode), 32'(ex_tag_mode));
      check("defect", 32'(bit_word.defect), 32'(0));
    end else begin
      check("idle word", 32'(|bit_word), 32'(0));
    end
    check("nco_index", 32'(nco_index), 32'(ex_nco_index));
    check("switch_ack", 32'(switch_ack), 32'(ex_ack));
    check("fe_switch", 32'(fe_switch), 32'(ex_fe));
    check("clamp", 32'(clamp), 32'(ex_clamp));
    check("period", 32'(period), 32'(ex_period));
  endtask

  initial begin
    int stim_count;
    int exp_count;
    if (!$value$plusargs("name=%s", name)) name = "interp";
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("exp=%s", exp_path)) begin
      $display("FAIL %s 1 errors (no +stim or +exp)", name);
      $finish;
    end
    stim_file = $fopen(stim_path, "r");
    exp_file  = $fopen(exp_path, "r");
    if (stim_file == 0 || exp_file == 0) begin
      $display("FAIL %s 1 errors (cannot open vectors)", name);
      $finish;
    end

    in_rst_n = 1'b0;
    apply();
    @(posedge clk);

    while (!$feof(
        stim_file
    )) begin
      stim_count = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          in_rst_n,
          in_soft,
          in_valid,
          in_sample[0],
          in_sample[1],
          in_sample[2],
          in_sample[3],
          in_freq_valid,
          in_freq,
          in_kick_valid,
          in_kick,
          in_load,
          in_now,
          in_act_period,
          in_act_target,
          in_pend_period,
          in_pend_target,
          in_req_valid,
          in_req_index,
          in_req_mode
      );
      if (stim_count <= 0) break;
      exp_count = $fscanf(
          exp_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          ex_valid,
          ex_index,
          ex_sample[0],
          ex_sample[1],
          ex_sample[2],
          ex_sample[3],
          ex_tag_active,
          ex_tag_lane,
          ex_tag_mode,
          ex_nco_index,
          ex_ack,
          ex_fe,
          ex_clamp,
          ex_period
      );
      lines++;
      if (stim_count != 20 || exp_count != 14) begin
        errors++;
        $display("line %0d: unparsed vector line", lines);
        break;
      end
      #1;
      apply();
      #1;
      compare();
      @(posedge clk);
    end

    if (lines == 0 || words == 0) begin
      errors++;
      $display("no vectors or no output words");
    end
    $display("%0d clocks, %0d bit words checked", lines, words);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 2000000);
    $display("watchdog expired after %0d lines", lines);
    $display("FAIL %s 1 errors", name);
    $finish;
  end

endmodule
