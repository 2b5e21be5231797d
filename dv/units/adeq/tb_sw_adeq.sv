// File-driven testbench of sw_adeq

`timescale 1ns / 1ps

module tb_sw_adeq;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 2_000_000;
  localparam int STIM_FIELDS = 43;
  localparam int EXPECT_FIELDS = 19;
  localparam int MODE_FIELDS = 13;
  localparam int ACTIVE_BASE = 6;
  localparam int PENDING_BASE = ACTIVE_BASE + MODE_FIELDS;
  localparam int WORD_BASE = PENDING_BASE + MODE_FIELDS;
  localparam int TAP_BASE = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  adapt_ctrl_t adapt_ctrl = '0;
  defect_state_t defect = '0;
  bit_word_t bit_word = '0;
  decision_word_t decision = '0;
  bit_word_t eq_word;
  logic signed [EQ_TAPS-1:0][EQ_TAP_W-1:0] taps;

  always #6.25 clk = !clk;

  sw_adeq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .bit_word_i   (bit_word),
      .decision_i   (decision),
      .eq_word_o    (eq_word),
      .tap_o        (taps)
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

  // Equalizer fields and PR levels of one mode entry from its stimulus fields
  function automatic mode_cfg_t mode_from(logic [31:0] f[STIM_FIELDS], int base);
    mode_cfg_t cfg = '0;
    cfg.eq.mu_shift = f[base][4:0];
    cfg.eq.leak_shift = f[base][12:8];
    cfg.detect.target = target_e'(f[base][16]);
    cfg.detect.level_a = f[base+1][LEVEL_W-1:0];
    cfg.detect.level_b = f[base+1][16+:LEVEL_W];
    for (int k = 0; k < EQ_TAPS; k++) cfg.eq.tap_init[k] = f[base+2+k][COEF_W-1:0];
    return cfg;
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
    logic [31:0] f[STIM_FIELDS];
    logic [31:0] e[EXPECT_FIELDS];

    if (!$value$plusargs("name=%s", name)) name = "adeq";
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

      got_stim   = 0;
      got_expect = 0;
      for (int i = 0; i < STIM_FIELDS; i++) got_stim += $fscanf(stim_fd, "%h", f[i]);
      if (got_stim <= 0) break;
      for (int i = 0; i < EXPECT_FIELDS; i++) got_expect += $fscanf(expect_fd, "%h", e[i]);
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
      adapt_ctrl = '0;
      adapt_ctrl.taps = f[4][0];
      defect = '0;
      defect.freeze = f[5][0];
      cfg_active = mode_from(f, ACTIVE_BASE);
      cfg_pending = mode_from(f, PENDING_BASE);
      bit_word.valid = f[WORD_BASE][0];
      bit_word.index = f[WORD_BASE+1][INDEX_W-1:0];
      for (int lane = 0; lane < LANES; lane++) begin
        bit_word.sample[lane] = f[WORD_BASE+2+lane][SAMPLE_W-1:0];
      end
      bit_word.defect = f[WORD_BASE+6][LANES-1:0];
      bit_word.tag = f[WORD_BASE+7][4:0];
      decision = '0;
      decision.valid = f[WORD_BASE+8][0];
      decision.index = f[WORD_BASE+9][INDEX_W-1:0];
      decision.bits = f[WORD_BASE+10][LANES-1:0];

      // Compare late in the same clock
      @(negedge clk);
      check("eq_word.valid", 32'(eq_word.valid), e[0], line);
      if (e[0][0]) begin
        check("eq_word.index", 32'(eq_word.index), e[1], line);
        for (int lane = 0; lane < LANES; lane++) begin
          check($sformatf("eq_word.sample[%0d]", lane), 32'(eq_word.sample[lane]) & 32'h3ff,
                e[2+lane], line);
        end
        check("eq_word.defect", 32'(eq_word.defect), e[6], line);
        check("eq_word.tag", 32'(eq_word.tag), e[7], line);
      end
      for (int k = 0; k < EQ_TAPS; k++) begin
        check($sformatf("tap[%0d]", k), 32'(taps[k]) & 32'hffff, e[TAP_BASE+k], line);
      end
      line++;
    end

    if (line == 0) begin
      errors++;
      $display("no vectors read");
    end
    if (errors == 0) $display("PASS %s (%0d clocks)", name, line);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
