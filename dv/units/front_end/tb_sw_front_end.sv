// File-driven unit testbench of sw_front_end

`timescale 1ns / 1ps

module tb_sw_front_end;

  import sw_pkg::*;

  localparam int MAX_CYCLES = 200000;
  localparam int MAX_REPORTS = 20;
  localparam int ENTRY_FIELDS = 3 + FIR_TAPS;
  localparam int CLOCK_FIELDS = 10;
  localparam int EXPECT_FIELDS = 7;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic soft_rst_i = 1'b0;
  logic fe_switch_i = 1'b0;
  mode_ctrl_t mode_ctrl_i = '0;
  mode_cfg_t cfg_active_i = '0;
  mode_cfg_t cfg_pending_i = '0;
  adc_word_t adc_i = '0;
  sample_word_t sample_o;
  logic [LANE_W:0] clip_o;

  always #5 clk = ~clk;

  sw_front_end dut (
      .clk_i        (clk),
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

  `include "sw_unit_tb.svh"

  int checked_words = 0;

  // Mode entry line: gain offset decim coef0 .. coef14
  task automatic read_entry(output fe_cfg_t entry);
    if (!read_stim(ENTRY_FIELDS)) stop("bad entry line");
    entry = '0;
    entry.gain = stim[0][GAIN_W-1:0];
    entry.offset = stim[1][OFFSET_W-1:0];
    entry.decim = decim_e'(stim[2][1:0]);
    for (int tap = 0; tap < FIR_TAPS; tap++) entry.coef[tap] = stim[3+tap][COEF_W-1:0];
  endtask

  // Clock line: rst_n soft load switch_now fe_switch valid code0 .. code3
  task automatic run_cycle();
    if (!read_stim(CLOCK_FIELDS)) stop("bad clock line");
    if (!read_expected(EXPECT_FIELDS)) stop("expected file too short");

    @(posedge clk);
    #1;
    rst_ni = stim[0][0];
    soft_rst_i = stim[1][0];
    mode_ctrl_i.load_active = stim[2][0];
    mode_ctrl_i.switch_now = stim[3][0];
    fe_switch_i = stim[4][0];
    adc_i.valid = stim[5][0];
    for (int lane = 0; lane < LANES; lane++) begin
      adc_i.code[lane] = stim[6+lane][ADC_W-1:0];
    end
    #1;

    // Compare every output in every clock
    begin
      logic mismatch;
      mismatch = (sample_o.valid !== expected[0][0]) || (clip_o !== expected[5][LANE_W:0]) ||
          (sample_o.fresh !== expected[6][LANES-1:0]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (sample_o.sample[lane] !== expected[1+lane][SAMPLE_W-1:0]) mismatch = 1'b1;
      end
      if (mismatch) begin
        errors++;
        if (errors <= MAX_REPORTS) begin
          $display(
              "cycle %0d: got %0b %h %h %h %h clip %0d fresh %h, expected %0h %h %h %h %h %0h %h",
              line, sample_o.valid, sample_o.sample[0], sample_o.sample[1], sample_o.sample[2],
              sample_o.sample[3], clip_o, sample_o.fresh, expected[0], expected[1][9:0],
              expected[2][9:0], expected[3][9:0], expected[4][9:0], expected[5],
              expected[6][3:0]);
        end
      end
      if (sample_o.valid === 1'b1) checked_words++;
    end
    line++;
  endtask

  initial begin
    string   kind;
    fe_cfg_t entry;

    open_vectors("front_end", MAX_CYCLES, ENTRY_FIELDS, EXPECT_FIELDS);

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
        stop($sformatf("unknown line kind %s", kind));
      end
    end

    if (checked_words == 0) stop("no sample word was checked");
    $display("%0d cycles, %0d sample words checked", line, checked_words);
    report();
  end

endmodule
