// File-driven unit testbench of sw_front_end

`timescale 1ns / 1ps

module tb_sw_front_end;

  import sw_pkg::*;

  localparam int MaxCycles = 200000;
  localparam int MaxReports = 20;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic soft_rst_i = 1'b0;
  logic fe_switch_i = 1'b0;
  mode_ctrl_t mode_ctrl_i = '0;
  mode_cfg_t cfg_active_i = '0;
  mode_cfg_t cfg_pending_i = '0;
  adc_word_t adc_i = '0;
  sample_word_t sample_o;
  logic [LANE_W:0] clip_o;

  always #5 clk_i = ~clk_i;

  sw_front_end dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .adc_i        (adc_i),
      .fe_switch_i  (fe_switch_i),
      .sample_o     (sample_o),
      .clip_o       (clip_o)
  );

  string name;
  string stim_path;
  string exp_path;
  int stim_fd;
  int exp_fd;
  int errors = 0;
  int cycles = 0;
  int checked_words = 0;

  task automatic fail_and_stop(string reason);
    $display("%s", reason);
    $display("FAIL %s %0d errors", name, errors + 1);
    $finish;
  endtask

  // Mode entry line: gain offset decim coef0 .. coef14
  task automatic read_entry(output fe_cfg_t entry);
    logic [31:0] field;
    entry = '0;
    if ($fscanf(stim_fd, "%h", field) != 1) fail_and_stop("bad entry line");
    entry.gain = field[GAIN_W-1:0];
    if ($fscanf(stim_fd, "%h", field) != 1) fail_and_stop("bad entry line");
    entry.offset = field[OFFSET_W-1:0];
    if ($fscanf(stim_fd, "%h", field) != 1) fail_and_stop("bad entry line");
    entry.decim = decim_e'(field[1:0]);
    for (int tap = 0; tap < FIR_TAPS; tap++) begin
      if ($fscanf(stim_fd, "%h", field) != 1) fail_and_stop("bad entry line");
      entry.coef[tap] = field[COEF_W-1:0];
    end
  endtask

  // Clock line: rst_n soft load switch_now fe_switch valid code0 .. code3
  task automatic run_cycle();
    logic [31:0] field[10];
    logic [31:0] expect_field[6];
    for (int i = 0; i < 10; i++) begin
      if ($fscanf(stim_fd, "%h", field[i]) != 1) fail_and_stop("bad clock line");
    end
    for (int i = 0; i < 6; i++) begin
      if ($fscanf(exp_fd, "%h", expect_field[i]) != 1) fail_and_stop("expected file too short");
    end

    @(posedge clk_i);
    #1;
    rst_ni = field[0][0];
    soft_rst_i = field[1][0];
    mode_ctrl_i.load_active = field[2][0];
    mode_ctrl_i.switch_now = field[3][0];
    fe_switch_i = field[4][0];
    adc_i.valid = field[5][0];
    for (int lane = 0; lane < LANES; lane++) begin
      adc_i.code[lane] = field[6+lane][ADC_W-1:0];
    end
    #1;

    // Compare every output in every clock
    begin
      logic mismatch;
      mismatch = (sample_o.valid !== expect_field[0][0]) || (clip_o !== expect_field[5][LANE_W:0]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (sample_o.sample[lane] !== expect_field[1+lane][SAMPLE_W-1:0]) mismatch = 1'b1;
      end
      if (mismatch) begin
        errors++;
        if (errors <= MaxReports) begin
          $display(
              "cycle %0d: got valid %0b samples %h %h %h %h clip %0d, expected %0h %h %h %h %h %0h",
              cycles, sample_o.valid, sample_o.sample[0], sample_o.sample[1], sample_o.sample[2],
              sample_o.sample[3], clip_o, expect_field[0], expect_field[1][9:0],
              expect_field[2][9:0], expect_field[3][9:0], expect_field[4][9:0], expect_field[5]);
        end
      end
      if (sample_o.valid === 1'b1) checked_words++;
    end
    cycles++;
  endtask

  // Watchdog
  always @(posedge clk_i) begin
    if (cycles > MaxCycles) fail_and_stop("watchdog: too many cycles");
  end

  initial begin
    string   kind;
    fe_cfg_t entry;

    if (!$value$plusargs("name=%s", name)) name = "front_end";
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("exp=%s", exp_path)) begin
      fail_and_stop("missing +stim or +exp");
    end
    stim_fd = $fopen(stim_path, "r");
    exp_fd  = $fopen(exp_path, "r");
    if (stim_fd == 0 || exp_fd == 0) fail_and_stop("cannot open stimulus or expected file");

    while ($fscanf(
        stim_fd, "%s", kind
    ) == 1) begin
      if (kind == "A") begin
        read_entry(entry);
        cfg_active_i.fe = entry;
      end else if (kind == "P") begin
        read_entry(entry);
        cfg_pending_i.fe = entry;
      end else if (kind == "C") begin
        run_cycle();
      end else begin
        fail_and_stop($sformatf("unknown line kind %s", kind));
      end
    end

    begin
      logic [31:0] extra;
      if ($fscanf(exp_fd, "%h", extra) == 1) fail_and_stop("expected file longer than stimulus");
    end
    if (cycles == 0 || checked_words == 0) fail_and_stop("no sample word was checked");

    $display("%0d cycles, %0d sample words checked", cycles, checked_words);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
