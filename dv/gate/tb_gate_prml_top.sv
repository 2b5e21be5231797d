// Reset from X on the synthesized sw_prml_top, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_prml_top;
  `include "sw_gate_check.svh"
  `include "sw_gate_apb.svh"

  localparam int TRAFFIC_CLOCKS = 3000;

  // Inputs
  logic adc_valid_i;
  logic [LANES*ADC_W-1:0] adc_data_i;
  logic m_axis_tready_i;

  // Outputs
  logic m_axis_tvalid_o;
  logic [AXIS_DATA_W-1:0] m_axis_tdata_o;
  logic [AXIS_USER_W-1:0] m_axis_tuser_o;
  logic m_axis_tlast_o;
  logic irq_o;

  sw_prml_top dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adc_valid_i    (adc_valid_i),
      .adc_data_i     (adc_data_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );

  assign input_unknown = apb_inputs_unknown || (^{adc_valid_i, adc_data_i, m_axis_tready_i}) === 1'bx;

  assign control_unknown = (^{m_axis_tvalid_o, m_axis_tlast_o, m_axis_tuser_o, pready_o, pslverr_o, irq_o}) === 1'bx;
  assign data_unknown = (^{m_axis_tdata_o, prdata_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "tvalid %b tlast %b tuser %h pready %b pslverr %b irq %b",
        m_axis_tvalid_o,
        m_axis_tlast_o,
        m_axis_tuser_o,
        pready_o,
        pslverr_o,
        irq_o
    );
  endfunction

  int beats = 0;
  int irq_clocks = 0;

  function automatic void check_outputs();
    // The interface defines tdata and prdata as zero when idle, so they must be known too
    if (data_unknown)
      report_unknown("data", $sformatf("tdata %h prdata %h", m_axis_tdata_o, prdata_o));
    if ((m_axis_tvalid_o & m_axis_tready_i) === 1'b1) beats++;
    if (irq_o === 1'b1) irq_clocks++;
  endfunction

  task automatic idle_inputs();
    adc_valid_i <= 1'b0;
    adc_data_i <= '0;
    m_axis_tready_i <= 1'b0;
    idle_apb();
  endtask

  // Random ADC words and backpressure while traffic runs
  bit traffic = 0;
  always @(posedge clk_i) begin
    if (traffic) begin
      adc_valid_i <= ($urandom % 4) != 0;
      adc_data_i <= $urandom;
      m_axis_tready_i <= ($urandom % 2) != 0;
    end else begin
      adc_valid_i <= 1'b0;
      adc_data_i <= '0;
      m_axis_tready_i <= 1'b0;
    end
  end

  task automatic reset_block();
    rst_ni <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk_i);
    rst_ni <= 1'b1;
  endtask

  // Register traffic: enable every interrupt, read status and counters, pulse the soft reset
  task automatic register_traffic();
    apb_access(1'b1, 16'h0024, 32'hFFFF_FFFF);
    repeat (4) begin
      apb_access(1'b0, 16'h0000, '0);
      apb_access(1'b0, 16'h0014, '0);
      apb_access(1'b0, 16'h0020, '0);
      apb_access(1'b0, 16'h001C, '0);
      apb_access(1'b0, 16'h0050, '0);
      apb_access(1'b1, 16'h0008, 32'h1);
      repeat (20) @(posedge clk_i);
      apb_access(1'b1, 16'h0008, 32'h0);
      apb_access(1'b1, 16'h0020, 32'hFFFF_FFFF);
      repeat (TRAFFIC_CLOCKS / 4) @(posedge clk_i);
    end
  endtask

  initial begin
    reset_from_x();

    // Traffic, then a reset under traffic and traffic again
    traffic = 1;
    register_traffic();
    reset_block();
    repeat (IDLE_CLOCKS) @(posedge clk_i);
    register_traffic();
    finish_check("sw_prml_top", $sformatf(
                 "%0d stream beats, %0d clocks with irq_o high", beats, irq_clocks));
  end
endmodule
