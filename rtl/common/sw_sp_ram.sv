// Single-port RAM wrapper: IHP 1024 x 32 macro under SW_SRAM_MACRO, else the behavioural model

`include "sw_assert.svh"

module sw_sp_ram #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef SW_SRAM_MACRO
  if (DEPTH != 1024 || WIDTH != 32) begin : g_bad_size
    $error("sw_sp_ram: only the 1024 x 32 macro is mapped");
  end

  // BIST port unused, A_DLY tied high as in the macro datasheet
  RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (req_i),
      .A_WEN      (req_i & we_i),
      .A_REN      (req_i & ~we_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       ({WIDTH{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );
`else
  sw_sp_ram_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );
`endif

  // Assertions
  /* verilator lint_off SYNCASYNCNET */  // rst_ni only gates the assertions here
  `SW_ASSERT_KNOWN(ReqKnown_A, req_i)
  `SW_ASSERT(AccessKnown_A, !req_i || !$isunknown({we_i, addr_i}))
  `SW_ASSERT(WriteDataKnown_A, !(req_i && we_i) || !$isunknown(wdata_i))
  `SW_ASSERT(AddressInRange_A, !req_i || 32'(addr_i) < DEPTH)
  /* verilator lint_on SYNCASYNCNET */

endmodule
