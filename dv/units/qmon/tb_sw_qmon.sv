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

  `include "sw_unit_tb.svh"

  int accesses = 0;

  function automatic sample_t [LANES-1:0] unpack_samples(input logic [63:0] packed_samples);
    sample_t [LANES-1:0] samples;
    for (int lane = 0; lane < LANES; lane++) begin
      samples[lane] = packed_samples[lane*SAMPLE_W+:SAMPLE_W];
    end
    return samples;
  endfunction

  initial begin
    open_vectors("qmon", MAX_CLOCKS_DEFAULT, STIM_FIELDS, EXPECT_FIELDS);

    while (read_vectors()) begin
      // Drive this clock
      @(posedge clk);
      #1;
      rst_n = stim[0][0];
      reg_req.setup = stim[1][0];
      reg_req.access = stim[2][0];
      reg_req.write = stim[3][0];
      reg_req.addr = stim[4][APB_ADDR_W-1:0];
      reg_req.wdata = stim[5][APB_DATA_W-1:0];
      reg_req.strb = stim[6][3:0];
      adc.valid = stim[7][0];
      adc.code = stim[8][31:0];
      fe.valid = stim[9][0];
      fe.sample = unpack_samples(stim[10]);
      interp.valid = stim[11][0];
      interp.sample = unpack_samples(stim[12]);
      interp.index = stim[13][INDEX_W-1:0];
      eq.valid = stim[14][0];
      eq.sample = unpack_samples(stim[15]);
      eq.index = stim[13][INDEX_W-1:0];
      detect.valid = stim[16][0];
      detect.index = stim[17][INDEX_W-1:0];
      detect.bits = stim[18][3:0];
      detect.erase = stim[19][3:0];
      phase_err.valid = stim[20][0];
      phase_err.error = stim[21][PHASE_ERR_W-1:0];
      margin.valid = stim[22][0];
      margin.margin = stim[23][VIT_MARGIN_W-1:0];
      defect_start = stim[24][0];
      lock_lost = stim[25][0];
      slip = stim[26][0];

      // Compare late in the same clock
      @(negedge clk);
      if (expected[0][0]) begin
        accesses++;
        check("rdata", reg_rsp.rdata, expected[1]);
        check("error", 32'(reg_rsp.error), expected[2]);
      end
      check("capture_done", 32'(capture_done), expected[3]);
      line++;
    end

    report($sformatf(" (%0d clocks, %0d accesses)", line, accesses));
  end

endmodule
