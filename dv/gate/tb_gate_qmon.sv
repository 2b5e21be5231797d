// Reset from X on the synthesized sw_qmon, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_qmon;
  `include "sw_gate_unit.svh"

  localparam logic [APB_ADDR_W-1:0] ADDR_QM_CTRL = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_CTRL = 16'h0510;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_MARK = 16'h0580;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_SPACE = 16'h05C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_WINDOW = 16'h1000;
  localparam int CAP_ARM_BIT = 28;
  localparam int WINDOW_WORDS = 1024;
  localparam int HIST_BINS = 15;

  logic [REG_REQ_BITS-1:0] reg_req_i;
  logic [ADC_WORD_BITS-1:0] adc_i;
  logic [SAMPLE_WORD_BITS-1:0] fe_i;
  logic [BIT_WORD_BITS-1:0] interp_i;
  logic [BIT_WORD_BITS-1:0] eq_i;
  logic [DETECT_WORD_BITS-1:0] detect_i;
  logic [PHASE_ERR_BITS-1:0] phase_err_i;
  logic [VIT_MARGIN_BITS-1:0] margin_i;
  logic defect_start_i;
  logic lock_lost_i;
  logic slip_i;

  logic [REG_RSP_BITS-1:0] reg_rsp_o;
  logic capture_done_o;

  sw_qmon dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .adc_i         (adc_i),
      .fe_i          (fe_i),
      .interp_i      (interp_i),
      .eq_i          (eq_i),
      .detect_i      (detect_i),
      .phase_err_i   (phase_err_i),
      .margin_i      (margin_i),
      .defect_start_i(defect_start_i),
      .lock_lost_i   (lock_lost_i),
      .slip_i        (slip_i),
      .capture_done_o(capture_done_o)
  );

  assign input_unknown = (^{reg_req_i, adc_i, fe_i, interp_i, eq_i, detect_i, phase_err_i, margin_i, defect_start_i, lock_lost_i, slip_i}) === 1'bx;

  // Control outputs: the access error and the capture-done pulse. The read data is data
  // here, and the top-level harness checks it as prdata.
  logic rsp_error;
  assign rsp_error = reg_rsp_o[0];

  assign control_unknown = (^{rsp_error, capture_done_o}) === 1'bx;
  assign data_unknown = (^reg_rsp_o) === 1'bx;

  function automatic string control_text();
    return $sformatf("error %b capture_done %b", rsp_error, capture_done_o);
  endfunction

  int accesses = 0;
  int error_clocks = 0;
  int captures = 0;

  function automatic void check_outputs();
    if (rsp_error === 1'b1) error_clocks++;
    if (capture_done_o === 1'b1) captures++;
  endfunction

  // Monitor access, fields in reg_req_t order (setup, access, write, addr, wdata, strb)
  task automatic register_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                                 input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W/8-1:0] strobe;
    strobe = write ? 4'($urandom) : '0;
    reg_req_i <= {1'b1, 1'b0, write, addr, data, strobe};
    @(posedge clk_i);
    reg_req_i <= {1'b0, 1'b1, write, addr, data, strobe};
    @(posedge clk_i);
    reg_req_i <= '0;
    accesses++;
  endtask

  // Writes of QM_CTRL and CAP_CTRL (arming the capture in half of them), reads of every
  // register, histogram bin and capture word, and accesses outside the map
  function automatic logic [APB_ADDR_W-1:0] random_address();
    case ($urandom % 6)
      0: return ADDR_QM_CTRL + APB_ADDR_W'(4 * ($urandom % 4));
      1: return ADDR_CAP_CTRL + APB_ADDR_W'(4 * ($urandom % 2));
      2: return ADDR_HIST_MARK + APB_ADDR_W'(4 * ($urandom % (HIST_BINS + 1)));
      3: return ADDR_HIST_SPACE + APB_ADDR_W'(4 * ($urandom % (HIST_BINS + 1)));
      4: return ADDR_WINDOW + APB_ADDR_W'(4 * ($urandom % WINDOW_WORDS));
      default: return APB_ADDR_W'($urandom);
    endcase
  endfunction

  task automatic register_traffic();
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    addr = random_address();
    data = $urandom;
    if (addr == ADDR_CAP_CTRL) data[CAP_ARM_BIT] = ($urandom % 2) != 0;
    register_access(($urandom % 3) == 0, addr, data);
  endtask

  // Stream inputs change on every clock while traffic runs
  bit streaming = 0;
  always @(posedge clk_i) begin
    if (streaming) begin
      adc_i <= random_bits(ADC_WORD_BITS);
      fe_i <= random_bits(SAMPLE_WORD_BITS);
      interp_i <= random_tagged_word(BIT_WORD_BITS);
      eq_i <= random_tagged_word(BIT_WORD_BITS);
      detect_i <= random_tagged_word(DETECT_WORD_BITS);
      phase_err_i <= random_bits(PHASE_ERR_BITS);
      margin_i <= random_bits(VIT_MARGIN_BITS);
      defect_start_i <= ($urandom % 512) == 0;
      lock_lost_i <= ($urandom % 1024) == 0;
      slip_i <= ($urandom % 1024) == 0;
    end
  end

  task automatic idle_inputs();
    reg_req_i <= '0;
    adc_i <= '0;
    fe_i <= '0;
    interp_i <= '0;
    eq_i <= '0;
    detect_i <= '0;
    phase_err_i <= '0;
    margin_i <= '0;
    defect_start_i <= 1'b0;
    lock_lost_i <= 1'b0;
    slip_i <= 1'b0;
  endtask

  // Traffic: random stream words on every clock and a register access in about one clock of
  // eight
  task automatic traffic(int count);
    int start;
    streaming = 1;
    start = clocks;
    while (clocks - start < count) begin
      if (($urandom % 7) == 0) register_traffic();
      else @(posedge clk_i);
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check(
        "sw_qmon", $sformatf(
        "%0d register accesses, %0d with an error, %0d captures", accesses, error_clocks, captures
        ));
  end
endmodule
