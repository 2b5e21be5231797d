// Random traffic around a reset for the unit harnesses, included in a harness that defines traffic

`include "sw_gate_check.svh"

localparam int TRAFFIC_CLOCKS = 4000;

// Traffic from the harness task, then a reset under traffic and traffic again
task automatic run_traffic();
  traffic(TRAFFIC_CLOCKS);
  rst_ni <= 1'b0;
  traffic(RESET_CLOCKS);
  rst_ni <= 1'b1;
  traffic(TRAFFIC_CLOCKS);
endtask

// Random word with a valid as its top bit and a switch tag in its low bits, valid in half the
// clocks. The tag is active in one valid word of 64, because every active tag loads the
// pending entry.
function automatic logic [RANDOM_MAX_W-1:0] random_tagged_word(input int width);
  logic [RANDOM_MAX_W-1:0] word;
  word = random_bits(width);
  word[width-1] = ($urandom % 2) != 0;
  word[TAG_W-1] = ($urandom % 64) == 0;
  return word;
endfunction

// Lock state that moves among its five values about every 100 clocks
localparam int LOCK_STATES = 5;

function automatic logic [LOCK_STATE_W-1:0] next_lock_state(input logic [LOCK_STATE_W-1:0] state);
  return ($urandom % 100) == 0 ? LOCK_STATE_W'($urandom % LOCK_STATES) : state;
endfunction
