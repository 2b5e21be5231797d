// Loop controls of the adaptive-unit harnesses, included after sw_gate_mode.svh

logic [ADAPT_CTRL_BITS-1:0] adapt_ctrl_i;
logic [DEFECT_STATE_BITS-1:0] defect_i;
logic [ADAPT_REINIT_BITS-1:0] reinit_i;

logic adapt_inputs_unknown;
assign adapt_inputs_unknown = (^{adapt_ctrl_i, defect_i, reinit_i}) === 1'bx;

task automatic idle_adapt();
  adapt_ctrl_i <= '0;
  defect_i <= '0;
  reinit_i <= '0;
endtask

// Freeze bits that change about every 500 clocks, a defect that starts in about one clock of
// 300 and lasts about 50 clocks, with its start and stop pulses, and a re-init request in one
// clock of 200 for any mix of loops and any bit index. The defect fields are in
// defect_state_t order (freeze, active, start, stop, first, last), and the request fields in
// adapt_reinit_t order (valid, baseline, taps, levels, index).
bit defect_active = 0;

task automatic random_adapt();
  logic start;
  logic stop;
  start = 1'b0;
  stop  = 1'b0;
  if (($urandom % 500) == 0) adapt_ctrl_i <= ADAPT_CTRL_BITS'($urandom);
  if (!defect_active && ($urandom % 300) == 0) begin
    defect_active = 1;
    start = 1'b1;
  end else if (defect_active && ($urandom % 50) == 0) begin
    defect_active = 0;
    stop = 1'b1;
  end
  defect_i <= {defect_active, defect_active, start, stop, (2 * INDEX_W)'(random_bits(2 * INDEX_W))};
  reinit_i <= {($urandom % 200) == 0, 3'($urandom), INDEX_W'($urandom)};
endtask
