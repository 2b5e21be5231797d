// File-driven testbench of sw_qmon

`timescale 1ns / 1ps

module tb_sw_qmon #(
    parameter int BIN_COUNT_W = 32
);

  import sw_pkg::*;

  localparam int STIM_FIELDS = 27;
  localparam int EXPECT_FIELDS = 4;
  localparam int MAX_CLOCKS_DEFAULT = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;
  adc_word_t adc = '0;
  sample_word_t fe = '0;
  bit_word_t interp = '0;
  bit_word_t eq = '0;
  detect_word_t detect = '0;
  phase_err_t phase_err = '0;
  vit_margin_t margin = '0;
  logic defect_start = 1'b0;
  logic lock_lost = 1'b0;
  logic slip = 1'b0;
  logic capture_done;

  always #6.25 clk = !clk;

  sw_qmon #(
      .BIN_COUNT_W(BIN_COUNT_W)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .adc_i         (adc),
      .fe_i          (fe),
      .interp_i      (interp),
      .eq_i          (eq),
      .detect_i      (detect),
      .phase_err_i   (phase_err),
      .margin_i      (margin),
      .defect_start_i(defect_start),
      .lock_lost_i   (lock_lost),
      .slip_i        (slip),
      .capture_done_o(capture_done)
  );

  int errors = 0;
  int cycles = 0;
  int accesses = 0;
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

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want,
                       input int line);
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("line %0d: %s is %h, expected %h", line + 1, what, got, want);
    end
  endtask

  function automatic sample_t [LANES-1:0] unpack_samples(input logic [63:0] packed_samples);
    sample_t [LANES-1:0] samples;
    for (int lane = 0; lane < LANES; lane++) begin
      samples[lane] = packed_samples[lane*SAMPLE_W+:SAMPLE_W];
    end
    return samples;
  endfunction

  initial begin
    int stim_fd;
    int expect_fd;
    int line = 0;
    string stim_path;
    string expect_path;
    logic [63:0] f[STIM_FIELDS];
    logic [31:0] e[EXPECT_FIELDS];

    if (!$value$plusargs("name=%s", name)) name = "qmon";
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

    while (!$feof(
        stim_fd
    )) begin
      int got_stim;
      int got_expect;

      got_stim = $fscanf(
          stim_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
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
          f[26]
      );
      if (got_stim <= 0) break;
      got_expect = $fscanf(expect_fd, "%h %h %h %h\n", e[0], e[1], e[2], e[3]);
      if (got_stim != STIM_FIELDS || got_expect != EXPECT_FIELDS) begin
        errors++;
        $display("line %0d: unparsed vector line", line + 1);
        break;
      end

      // Drive this clock
      @(posedge clk);
      #1;
      rst_n = f[0][0];
      reg_req.setup = f[1][0];
      reg_req.access = f[2][0];
      reg_req.write = f[3][0];
      reg_req.addr = f[4][APB_ADDR_W-1:0];
      reg_req.wdata = f[5][APB_DATA_W-1:0];
      reg_req.strb = f[6][3:0];
      adc.valid = f[7][0];
      adc.code = f[8][31:0];
      fe.valid = f[9][0];
      fe.sample = unpack_samples(f[10]);
      interp.valid = f[11][0];
      interp.sample = unpack_samples(f[12]);
      interp.index = f[13][INDEX_W-1:0];
      eq.valid = f[14][0];
      eq.sample = unpack_samples(f[15]);
      eq.index = f[13][INDEX_W-1:0];
      detect.valid = f[16][0];
      detect.index = f[17][INDEX_W-1:0];
      detect.bits = f[18][3:0];
      detect.erase = f[19][3:0];
      phase_err.valid = f[20][0];
      phase_err.error = f[21][PHASE_ERR_W-1:0];
      margin.valid = f[22][0];
      margin.margin = f[23][VIT_MARGIN_W-1:0];
      defect_start = f[24][0];
      lock_lost = f[25][0];
      slip = f[26][0];

      // Compare late in the same clock
      @(negedge clk);
      if (e[0][0]) begin
        accesses++;
        check("rdata", reg_rsp.rdata, e[1], line);
        check("error", 32'(reg_rsp.error), e[2], line);
      end
      check("capture_done", 32'(capture_done), e[3], line);
      line++;
    end

    if (line == 0) begin
      errors++;
      $display("no vectors read");
    end
    if (errors == 0) $display("PASS %s (%0d clocks, %0d accesses)", name, line, accesses);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
