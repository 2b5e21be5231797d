// Port bundle of sw_prml_top for the top-level testbench

interface sw_tb_if (
    input logic clk_i
);
  import sw_pkg::*;

  logic rst_ni;

  // ADC
  logic adc_valid_i;
  adc_code_t [LANES-1:0] adc_data_i;

  // AXI4-Stream
  logic m_axis_tvalid_o;
  logic m_axis_tready_i;
  logic [AXIS_DATA_W-1:0] m_axis_tdata_o;
  logic [AXIS_USER_W-1:0] m_axis_tuser_o;
  logic m_axis_tlast_o;

  // APB4
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [APB_ADDR_W-1:0] paddr_i;
  logic [APB_DATA_W-1:0] pwdata_i;
  logic [3:0] pstrb_i;
  logic [2:0] pprot_i;
  logic [APB_DATA_W-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;

  logic irq_o;
endinterface
