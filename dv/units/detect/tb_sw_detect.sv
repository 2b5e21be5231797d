// File-driven testbench of sw_detect

`timescale 1ns / 1ps

module tb_sw_detect;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 1_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  bit_word_t bit_word = '0;
  logic signed [SAMPLE_W:0] corrected;
  lock_state_e lock_state = LOCK_TRACK;
  decision_word_t decision;
  detect_word_t detect;
  logic [2:0] corrections;

  always #6.25 clk = !clk;

  sw_detect dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .bit_word_i       (bit_word),
      .lock_state_i     (lock_state),
      .decision_o       (decision),
      .detect_o         (detect),
      .rll_corrections_o(corrections)
  );

  int errors = 0;
  int cycles = 0;
  int max_clocks = MAX_CLOCKS_DEFAULT;
  string name;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_clocks) begin
      $display("FAIL %s %0d errors (watchdog)", name, errors + 1);
      $finish;
    end
  end

  task automatic apply_mode(input logic [2:0] field, output mode_cfg_t cfg);
    cfg = '0;
    cfg.detect.target = target_e'(field[0]);
    cfg.detect.rll = rll_e'(field[1]);
    cfg.detect.rll_enable = field[2];
  endtask

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want,
                       input int line);
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("line %0d: %s is %h, expected %h", line + 1, what, got, want);
    end
  endtask

  initial begin
    int stim_fd;
    int expect_fd;
    int line = 0;
    string stim_path;
    string expect_path;
    logic [31:0] f[0:15];
    logic [31:0] e[0:20];

    if (!$value$plusargs("name=%s", name)) name = "detect";
    void'($value$plusargs("max_clocks=%d", max_clocks));
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("FAIL %s 1 errors (missing +stim or +expect)", name);
      $finish;
    end
    stim_fd   = $fopen(stim_path, "r");
    expect_fd = $fopen(expect_path, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $display("FAIL %s 1 errors (cannot open vectors)", name);
      $finish;
    end

    // Reset
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (!$feof(
        stim_fd
    )) begin
      int got_stim;
      int got_expect;
      mode_cfg_t active;
      mode_cfg_t pending;

      got_stim = $fscanf(
          stim_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15]
      );
      if (got_stim <= 0) break;
      got_expect = $fscanf(
          expect_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          e[0],
          e[1],
          e[2],
          e[3],
          e[4],
          e[5],
          e[6],
          e[7],
          e[8],
          e[9],
          e[10],
          e[11],
          e[12],
          e[13],
          e[14],
          e[15],
          e[16],
          e[17],
          e[18],
          e[19],
          e[20]
      );
      if (got_stim != 16 || got_expect != 21) begin
        errors++;
        $display("line %0d: unparsed vector line", line + 1);
        break;
      end

      // Drive this clock
      @(posedge clk);
      #1;
      rst_n = f[0][0];
      soft_rst = f[1][0];
      mode_ctrl = '0;
      mode_ctrl.load_active = f[2][0];
      mode_ctrl.switch_now = f[3][0];
      apply_mode(f[4][2:0], active);
      apply_mode(f[5][2:0], pending);
      cfg_active = active;
      cfg_pending = pending;
      bit_word.valid = f[6][0];
      bit_word.index = f[7][15:0];
      // The baseline column is applied here, as the asymmetry unit does at the top level
      for (int lane = 0; lane < LANES; lane++) begin
        corrected = (SAMPLE_W + 1)'(sample_t'(f[8+lane][SAMPLE_W-1:0])) -
            (SAMPLE_W + 1)'(sample_t'(f[14][SAMPLE_W-1:0]));
        if (corrected > (SAMPLE_W + 1)'(511)) bit_word.sample[lane] = sample_t'(511);
        else if (corrected < -(SAMPLE_W + 1)'(512)) bit_word.sample[lane] = sample_t'(-512);
        else bit_word.sample[lane] = corrected[SAMPLE_W-1:0];
      end
      bit_word.defect = f[12][3:0];
      bit_word.tag = f[13][4:0];
      lock_state = lock_state_e'(f[15][2:0]);

      // Compare late in the same clock
      @(negedge clk);
      check("decision.valid", 32'(decision.valid), e[0], line);
      if (e[0][0]) begin
        check("decision.index", 32'(decision.index), e[1], line);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("decision.sample[%0d]", lane), 32'(decision.sample[lane]) & 32'h3ff,
                e[2+lane], line);
          check($sformatf("decision.midpoint[%0d]", lane), 32'(decision.midpoint[lane]) & 32'h3ff,
                e[6+lane], line);
        end
        check("decision.raw", 32'(decision.raw), e[10], line);
        check("decision.bits", 32'(decision.bits), e[11], line);
        check("decision.corrected", 32'(decision.corrected), e[12], line);
        check("decision.defect", 32'(decision.defect), e[13], line);
        check("decision.tag", 32'(decision.tag), e[14], line);
      end
      check("detect.valid", 32'(detect.valid), e[15], line);
      if (e[15][0]) begin
        check("detect.index", 32'(detect.index), e[16], line);
        check("detect.bits", 32'(detect.bits), e[17], line);
        check("detect.erase", 32'(detect.erase), e[18], line);
        check("detect.tag", 32'(detect.tag), e[19], line);
      end
      check("rll_corrections", 32'(corrections), e[20], line);
      line++;
    end

    if (line == 0) begin
      errors++;
      $display("no vectors read");
    end
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
