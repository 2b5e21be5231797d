// APB4 requester of the gate-level harnesses, included after sw_gate_check.svh

localparam int APB_WAIT_LIMIT = 16;

logic psel_i;
logic penable_i;
logic pwrite_i;
logic [APB_ADDR_W-1:0] paddr_i;
logic [APB_DATA_W-1:0] pwdata_i;
logic [APB_DATA_W/8-1:0] pstrb_i;
logic [2:0] pprot_i;

logic apb_inputs_unknown;
assign apb_inputs_unknown = (^{psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i}) === 1'bx;

logic [APB_DATA_W-1:0] prdata_o;
logic pready_o;
logic pslverr_o;

task automatic idle_apb();
  psel_i <= 1'b0;
  penable_i <= 1'b0;
  pwrite_i <= 1'b0;
  paddr_i <= '0;
  pwdata_i <= '0;
  pstrb_i <= '0;
  pprot_i <= '0;
endtask

// One transfer. It is left out while rst_ni is low, because pready is low in reset. A pready
// that stays low or unknown ends the wait after APB_WAIT_LIMIT clocks with an error, so that a
// stuck netlist cannot hang the run.
task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] data,
                          input logic [APB_DATA_W/8-1:0] strobe = '1);
  int waits;
  @(posedge clk_i);
  if (rst_ni !== 1'b1) return;
  psel_i <= 1'b1;
  penable_i <= 1'b0;
  pwrite_i <= write;
  paddr_i <= addr;
  pwdata_i <= data;
  pstrb_i <= write ? strobe : '0;
  pprot_i <= 3'($urandom);
  @(posedge clk_i);
  penable_i <= 1'b1;
  waits = 0;
  do begin
    @(posedge clk_i);
    waits++;
  end while (pready_o !== 1'b1 && waits < APB_WAIT_LIMIT);
  if (pready_o !== 1'b1) begin
    errors++;
    $display("ERROR %t APB access to %h not completed in %0d clocks, pready %b", $realtime, addr,
             APB_WAIT_LIMIT, pready_o);
  end
  psel_i <= 1'b0;
  penable_i <= 1'b0;
endtask
