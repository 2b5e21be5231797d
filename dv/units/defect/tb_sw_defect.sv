// File-driven testbench of sw_defect

`timescale 1ns / 1ps

module tb_sw_defect;

  import sw_pkg::*;

  localparam int MAX_CLOCKS_DEFAULT = 1_000_000;
  localparam int STIM_FIELDS = 22;
  localparam int EXPECT_FIELDS = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic soft_rst = 1'b0;
  mode_ctrl_t mode_ctrl = '0;
  mode_cfg_t cfg_active = '0;
  mode_cfg_t cfg_pending = '0;
  bit_word_t bit_word = '0;
  detect_word_t detect_in = '0;
  defect_state_t defect;
  detect_word_t detect_out;

  always #6.25 clk = !clk;

  sw_defect dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .soft_rst_i   (soft_rst),
      .mode_ctrl_i  (mode_ctrl),
      .cfg_active_i (cfg_active),
      .cfg_pending_i(cfg_pending),
      .bit_word_i   (bit_word),
      .detect_i     (detect_in),
      .defect_o     (defect),
      .detect_o     (detect_out)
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

  // Mode entry words DEF_ENV, DEF_LEVEL and DEF_GUARD into a configuration
  function automatic mode_cfg_t to_cfg(logic [31:0] env, logic [31:0] level, logic [31:0] guard);
    mode_words_t words;
    words = '0;
    words[MW_DEF_ENV] = env;
    words[MW_DEF_LEVEL] = level;
    words[MW_DEF_GUARD] = guard;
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

    if (!$value$plusargs("name=%s", name)) name = "defect";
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
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          f[21]
      );
      if (got_stim <= 0) break;
      got_expect = $fscanf(
          expect_fd,
          "%h %h %h %h %h %h %h %h %h %h %h\n",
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
          e[10]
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
      bit_word.valid = f[10][0];
      bit_word.index = f[11][15:0];
      for (int lane = 0; lane < LANES; lane++) bit_word.sample[lane] = f[12+lane][SAMPLE_W-1:0];
      bit_word.defect = '0;
      bit_word.tag = f[16][4:0];
      detect_in.valid = f[17][0];
      detect_in.index = f[18][15:0];
      detect_in.bits = f[19][3:0];
      detect_in.erase = f[20][3:0];
      detect_in.tag = f[21][4:0];

      // Compare late in the same clock
      @(negedge clk);
      check("defect.freeze", 32'(defect.freeze), e[0], line);
      check("defect.active", 32'(defect.active), e[1], line);
      check("defect.start", 32'(defect.start), e[2], line);
      check("defect.stop", 32'(defect.stop), e[3], line);
      check("defect.first", 32'(defect.first), e[4], line);
      check("defect.last", 32'(defect.last), e[5], line);
      check("detect.valid", 32'(detect_out.valid), e[6], line);
      if (e[6][0]) begin
        check("detect.index", 32'(detect_out.index), e[7], line);
        check("detect.bits", 32'(detect_out.bits), e[8], line);
        check("detect.erase", 32'(detect_out.erase), e[9], line);
        check("detect.tag", 32'(detect_out.tag), e[10], line);
      end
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
