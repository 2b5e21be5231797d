// Clock, reset from X and unknown-output check of the gate-level harnesses, included in a harness
// that defines idle_inputs, control_text and check_outputs

`include "sw_gate_widths.svh"

localparam int RESET_CLOCKS = 8;
localparam int IDLE_CLOCKS = 64;
localparam int REPORT_LIMIT = 20;
localparam int NO_RESET_CLOCKS = 1024;
localparam int RANDOM_MAX_W = 1024;

logic clk_i = 1'b0;
always #6.25 clk_i = ~clk_i;

logic rst_ni;

// Each harness assigns these by an XOR reduction, because Icarus 13 can report $isunknown wrongly
// on a concatenation. An unknown input is a fault of the harness and fails the run too.
logic control_unknown;
logic data_unknown;
logic input_unknown;

bit   checking = 0;
int   clocks = 0;
int   errors = 0;
int   control_clocks = 0;
int   data_clocks = 0;

function automatic void report_unknown(input string kind, input string text);
  errors++;
  if (errors <= REPORT_LIMIT) $display("ERROR %t %s output unknown: %s", $realtime, kind, text);
endfunction

function automatic void report_counts();
  $display(
      "INFO %0d clocks checked, %0d with a control output unknown, %0d with a data output unknown",
      clocks, control_clocks, data_clocks);
endfunction

// Control outputs fail the check, data outputs are counted, and the harness adds its own checks.
// A run without the first reset only has to show the unknown state, so it stops early.
always @(negedge clk_i) begin
  if (checking) begin
    clocks++;
    if (control_unknown) begin
      control_clocks++;
      report_unknown("control", control_text());
    end
    if (data_unknown) data_clocks++;
    if (input_unknown) begin
      errors++;
      if (errors <= REPORT_LIMIT) $display("ERROR %t harness input unknown", $realtime);
    end
    check_outputs();
    if ($test$plusargs("no_reset") && clocks == NO_RESET_CLOCKS) begin
      report_counts();
      $display("FAIL gate_reset without the first reset, %0d errors", errors);
      $finish;
    end
  end
end

function automatic logic [RANDOM_MAX_W-1:0] random_bits(input int width);
  logic [RANDOM_MAX_W-1:0] bits;
  if (width > RANDOM_MAX_W)
    $fatal(1, "random_bits: %0d bits asked, %0d at most", width, RANDOM_MAX_W);
  bits = '0;
  for (int i = 0; i < width; i++) bits[i] = $urandom % 2;
  return bits;
endfunction

// Every flop starts at X. Inputs are known from the start and rst_ni falls after 1 ns. With
// +no_reset the first reset is left out, which must fail the check.
task automatic reset_from_x();
  int seed;
  idle_inputs();
  seed = 1;
  void'($urandom(seed));
  $timeformat(-9, 1, " ns", 0);
  rst_ni = 1'bx;
  #1 rst_ni = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
  @(posedge clk_i);
  checking = 1;
  repeat (RESET_CLOCKS - 1) @(posedge clk_i);
  rst_ni <= 1'b1;
  repeat (IDLE_CLOCKS) @(posedge clk_i);
endtask

task automatic finish_check(input string top, input string summary);
  @(negedge clk_i);
  report_counts();
  $display("INFO %s", summary);
  if (errors == 0) $display("PASS gate_reset %s", top);
  else $display("FAIL gate_reset %s %0d errors", top, errors);
  $finish;
endtask
