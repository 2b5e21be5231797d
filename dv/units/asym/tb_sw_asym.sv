// File-driven testbench of sw_asym, with the decision words of the closed loop from the file

`timescale 1ns / 1ps

module tb_sw_asym;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 1_000_000;
  localparam int STIM_FIELDS = 30;
  localparam int EXPECT_FIELDS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  adapt_ctrl_t adapt_ctrl = '0;
  defect_state_t defect = '0;
  lock_state_e lock_state = LOCK_TRACK;
  decision_word_t decision = '0;
  bit_word_t bit_word = '0;
  bit_word_t corrected;
  bit_word_t limited;
  sample_t baseline;

  always #6.25 clk = !clk;

  sw_asym dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .lock_state_i (lock_state),
      .decision_i   (decision),
      .bit_word_i   (bit_word),
      .corrected_o  (corrected),
      .limited_o    (limited),
      .baseline_o   (baseline)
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

  // Mode entry words ASYM_CTRL, LIMIT_EQ and DETECT_CTRL into a configuration
  function automatic mode_cfg_t to_cfg(logic [31:0] asym_ctrl, logic [31:0] limit_eq,
                                       logic [31:0] detect_ctrl);
    mode_words_t words;
    words = '0;
    words[MW_ASYM_CTRL] = asym_ctrl;
    words[MW_LIMIT_EQ] = limit_eq;
    words[MW_DETECT_CTRL] = detect_ctrl;
    return mode_decode(words);
  endfunction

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
    logic [31:0] f[0:STIM_FIELDS-1];
    logic [31:0] e[0:EXPECT_FIELDS-1];

    if (!$value$plusargs("name=%s", name)) name = "asym";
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

      got_stim = $fscanf(
          stim_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          f[15],
          f[16],
          f[17],
          f[18],
          f[19],
          f[20],
          f[21],
          f[22],
          f[23],
          f[24],
          f[25],
          f[26],
          f[27],
          f[28],
          f[29]
      );
      if (got_stim <= 0) break;
      got_expect = $fscanf(
          expect_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          e[11]
      );
      if (got_stim != STIM_FIELDS || got_expect != EXPECT_FIELDS) begin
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
      cfg_active = to_cfg(f[4], f[5], f[6]);
      cfg_pending = to_cfg(f[7], f[8], f[9]);
      adapt_ctrl = '0;
      adapt_ctrl.baseline = f[10][0];
      defect = '0;
      defect.freeze = f[11][0];
      lock_state = lock_state_e'(f[29][2:0]);
      bit_word.valid = f[12][0];
      bit_word.index = f[13][15:0];
      for (int lane = 0; lane < LANES; lane++) bit_word.sample[lane] = f[14+lane][SAMPLE_W-1:0];
      bit_word.defect = '0;
      bit_word.tag = f[18][4:0];
      decision = '0;
      decision.valid = f[19][0];
      decision.bits = f[20][3:0];
      for (int lane = 0; lane < LANES; lane++) begin
        decision.sample[lane]   = f[21+lane][SAMPLE_W-1:0];
        decision.midpoint[lane] = f[25+lane][SAMPLE_W-1:0];
      end

      // Compare late in the same clock
      @(negedge clk);
      check("corrected.valid", 32'(corrected.valid), e[0], line);
      check("limited.valid", 32'(limited.valid), e[0], line);
      if (e[0][0]) begin
        check("corrected.index", 32'(corrected.index), e[1], line);
        check("limited.index", 32'(limited.index), e[1], line);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("corrected.sample[%0d]", lane), 32'(corrected.sample[lane]) & 32'h3ff,
                e[2+lane], line);
          check($sformatf("limited.sample[%0d]", lane), 32'(limited.sample[lane]) & 32'h3ff,
                e[6+lane], line);
        end
        check("corrected.tag", 32'(corrected.tag), e[10], line);
        check("limited.tag", 32'(limited.tag), e[10], line);
      end
      check("baseline", 32'(baseline) & 32'h3ff, e[11], line);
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
