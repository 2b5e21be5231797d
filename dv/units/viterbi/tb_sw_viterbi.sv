// File-driven testbench of sw_viterbi and sw_detect_select

`timescale 1ns / 1ps

module tb_sw_viterbi;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 2_000_000;
  localparam int STIM_FIELDS = 29;
  localparam int EXPECT_FIELDS = 23;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  adapt_ctrl_t adapt_ctrl = '0;
  defect_state_t defect = '0;
  bit_word_t eq_word = '0;
  detect_word_t threshold = '0;
  detect_word_t viterbi;
  vit_margin_t margin;
  logic signed [VIT_LEVELS-1:0][VIT_LEVEL_W-1:0] levels;
  detect_word_t selected;
  lane_mask_t disagree;

  always #6.25 clk = !clk;

  sw_viterbi dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .adapt_ctrl_i (adapt_ctrl),
      .defect_i     (defect),
      .eq_word_i    (eq_word),
      .detect_o     (viterbi),
      .margin_o     (margin),
      .levels_o     (levels)
  );

  sw_detect_select u_select (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .viterbi_i    (viterbi),
      .threshold_i  (threshold),
      .detect_o     (selected),
      .disagree_o   (disagree)
  );

  int errors = 0;
  int cycles = 0;
  int max_clocks = MAX_CLOCKS_DEFAULT;
  int words_out = 0;
  string name;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_clocks) begin
      $display("FAIL %s %0d errors (watchdog)", name, errors + 1);
      $finish;
    end
  end

  function automatic mode_cfg_t mode_of(input logic [31:0] target, input logic [31:0] level_a,
                                        input logic [31:0] level_b, input logic [31:0] thresh,
                                        input logic [31:0] detector);
    mode_cfg_t cfg;
    cfg = '0;
    cfg.detect.target = target_e'(target[0]);
    cfg.detect.level_a = level_a[LEVEL_W-1:0];
    cfg.detect.level_b = level_b[LEVEL_W-1:0];
    cfg.detect.detector = detector_e'(detector[0]);
    cfg.vit.threshold = thresh[7:0];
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

    if (!$value$plusargs("name=%s", name)) name = "viterbi";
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
      for (int field = 0; field < STIM_FIELDS; field++) begin
        got_stim += $fscanf(stim_fd, "%h", f[field]);
      end
      if (got_stim <= 0) break;
      for (int field = 0; field < EXPECT_FIELDS; field++) begin
        got_expect += $fscanf(expect_fd, "%h", e[field]);
      end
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
      cfg_active = mode_of(f[4], f[5], f[6], f[7], f[8]);
      cfg_pending = mode_of(f[9], f[10], f[11], f[12], f[13]);
      adapt_ctrl = '0;
      adapt_ctrl.levels = f[14][0];
      defect = '0;
      defect.freeze = f[15][0];
      eq_word.valid = f[16][0];
      eq_word.index = f[17][INDEX_W-1:0];
      for (int lane = 0; lane < LANES; lane++) eq_word.sample[lane] = f[18+lane][SAMPLE_W-1:0];
      eq_word.defect = f[22][LANES-1:0];
      eq_word.tag = f[23][4:0];
      threshold.valid = f[24][0];
      threshold.index = f[25][INDEX_W-1:0];
      threshold.bits = f[26][LANES-1:0];
      threshold.erase = f[27][LANES-1:0];
      threshold.tag = f[28][4:0];

      // Compare late in the same clock
      @(negedge clk);
      check("detect.valid", 32'(viterbi.valid), e[0], line);
      if (e[0][0]) begin
        words_out++;
        check("detect.index", 32'(viterbi.index), e[1], line);
        check("detect.bits", 32'(viterbi.bits), e[2], line);
        check("detect.erase", 32'(viterbi.erase), e[3], line);
        check("detect.tag", 32'(viterbi.tag), e[4], line);
      end
      check("margin.valid", 32'(margin.valid), e[5], line);
      if (e[5][0]) check("margin.margin", 32'(margin.margin), e[6], line);
      for (int branch = 0; branch < VIT_LEVELS; branch++) begin
        check($sformatf("level[%0d]", branch), 32'(levels[branch]) & 32'h3ff, e[7+branch], line);
      end
      check("select.valid", 32'(selected.valid), e[17], line);
      if (e[17][0]) begin
        check("select.index", 32'(selected.index), e[18], line);
        check("select.bits", 32'(selected.bits), e[19], line);
        check("select.erase", 32'(selected.erase), e[20], line);
        check("select.tag", 32'(selected.tag), e[21], line);
      end
      check("disagree", 32'(disagree), e[22], line);
      line++;
    end

    if (line == 0 || words_out == 0) begin
      errors++;
      $display("no vectors read or no decided word expected");
    end
    if (errors == 0) $display("PASS %s (%0d clocks, %0d decided words)", name, line, words_out);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
