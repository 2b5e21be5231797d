// Random traffic around a reset for the unit harnesses, included in a harness that defines traffic

`include "sw_gate_check.svh"

localparam int TrafficClocks = 4000;

// Traffic from the harness task, then a reset under traffic and traffic again
task automatic run_traffic();
  traffic(TrafficClocks);
  rst_ni <= 1'b0;
  traffic(ResetClocks);
  rst_ni <= 1'b1;
  traffic(TrafficClocks);
endtask
