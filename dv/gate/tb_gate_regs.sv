// Reset from X on the synthesized sw_regs, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_regs;
  `include "sw_gate_unit.svh"
  `include "sw_gate_apb.svh"

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE_CTRL = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] MODE_FIRST = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] QMON_FIRST = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] CAPTURE_FIRST = 16'h1000;
  localparam int MODE_TABLE_WORDS = 256;
  localparam int QMON_WORDS = 64;
  localparam int CAPTURE_WORDS = 1024;
  localparam int GLOBAL_WORDS = 64;

  logic [HW_EVENTS_BITS-1:0] events_i;
  logic [HW_STATUS_BITS-1:0] status_i;
  logic [REG_RSP_BITS-1:0] qmon_rsp_i;

  logic [REG_REQ_BITS-1:0] qmon_req_o;
  logic [ADAPT_CTRL_BITS-1:0] adapt_ctrl_o;
  logic [MODE_CTRL_BITS-1:0] mode_ctrl_o;
  logic [MODE_CFG_BITS-1:0] cfg_active_o;
  logic [MODE_CFG_BITS-1:0] cfg_pending_o;
  logic irq_o;

  sw_regs dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .events_i     (events_i),
      .status_i     (status_i),
      .qmon_req_o   (qmon_req_o),
      .qmon_rsp_i   (qmon_rsp_i),
      .adapt_ctrl_o (adapt_ctrl_o),
      .mode_ctrl_o  (mode_ctrl_o),
      .cfg_active_o (cfg_active_o),
      .cfg_pending_o(cfg_pending_o),
      .irq_o        (irq_o)
  );

  assign input_unknown = apb_inputs_unknown || (^{events_i, status_i, qmon_rsp_i}) === 1'bx;

  // Control outputs: the APB handshake and error, the interrupt, the forwarded access strobes,
  // the freeze bits, the mode controls and both mode entries. The entries count as control
  // because every unit takes its mode from them. The read data and the forwarded address,
  // write data and strobes are data.
  logic [2:0] qmon_strobes;
  assign qmon_strobes = qmon_req_o[REG_REQ_BITS-1-:3];

  assign control_unknown = (^{pready_o, pslverr_o, irq_o, qmon_strobes, adapt_ctrl_o, mode_ctrl_o, cfg_active_o, cfg_pending_o}) === 1'bx;
  assign data_unknown = (^{prdata_o, qmon_req_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "pready %b pslverr %b irq %b qmon setup/access/write %b adapt %b mode_ctrl %b, active entry %s, pending entry %s",
        pready_o,
        pslverr_o,
        irq_o,
        qmon_strobes,
        adapt_ctrl_o,
        mode_ctrl_o,
        (^cfg_active_o) === 1'bx ? "unknown" : "known",
        (^cfg_pending_o) === 1'bx ? "unknown" : "known"
    );
  endfunction

  int accesses = 0;
  int error_clocks = 0;
  int irq_clocks = 0;

  function automatic void check_outputs();
    if ((psel_i & penable_i & pready_o) === 1'b1) accesses++;
    if (pslverr_o === 1'b1) error_clocks++;
    if (irq_o === 1'b1) irq_clocks++;
  endfunction

  // Hardware events and status change on every clock while traffic runs
  bit streaming = 0;
  always @(posedge clk_i) begin
    if (streaming) begin
      events_i   <= ($urandom % 8) == 0 ? random_bits(HW_EVENTS_BITS) : '0;
      status_i   <= random_bits(HW_STATUS_BITS);
      qmon_rsp_i <= {APB_DATA_W'($urandom), ($urandom % 8) == 0};
    end
  end

  // Writes and reads over the global registers, the four mode entries, the monitor and the
  // capture window, and some outside the map. Mode switches are armed or forced in a few of
  // the MODE_CTRL writes, because random data would set the bits in half of them.
  function automatic logic [APB_ADDR_W-1:0] random_address();
    case ($urandom % 8)
      0, 1: return APB_ADDR_W'(4 * ($urandom % GLOBAL_WORDS));
      2, 3, 4: return MODE_FIRST + APB_ADDR_W'(4 * ($urandom % MODE_TABLE_WORDS));
      5: return QMON_FIRST + APB_ADDR_W'(4 * ($urandom % QMON_WORDS));
      6: return CAPTURE_FIRST + APB_ADDR_W'(4 * ($urandom % CAPTURE_WORDS));
      default: return APB_ADDR_W'($urandom);
    endcase
  endfunction

  task automatic register_traffic();
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    addr = random_address();
    data = $urandom;
    if (addr == ADDR_MODE_CTRL) data[9:8] = ($urandom % 4) == 0 ? 2'($urandom) : 2'b00;
    if (addr == ADDR_CTRL) data[0] = ($urandom % 4) == 0;
    apb_access(($urandom % 2) == 0, addr, data, 4'($urandom));
  endtask

  task automatic idle_inputs();
    idle_apb();
    events_i   <= '0;
    status_i   <= '0;
    qmon_rsp_i <= '0;
  endtask

  // Traffic: every interrupt enabled at the start, then back-to-back accesses with random
  // gaps
  task automatic traffic(int count);
    int start;
    streaming = 1;
    start = clocks;
    apb_access(1'b1, ADDR_IRQ_ENABLE, '1);
    while (clocks - start < count) begin
      register_traffic();
      if (($urandom % 4) == 0) repeat ($urandom % 8) @(posedge clk_i);
      if (($urandom % 64) == 0) apb_access(1'b1, ADDR_IRQ_STATUS, '1);
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_regs", $sformatf(
                 "%0d APB accesses, %0d with PSLVERR, %0d clocks with irq_o high",
                 accesses,
                 error_clocks,
                 irq_clocks
                 ));
  end
endmodule
