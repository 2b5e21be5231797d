// Mode inputs of the unit harnesses, included in the module body

`include "sw_gate_unit.svh"

logic soft_rst_i;
logic [MODE_CTRL_BITS-1:0] mode_ctrl_i;
logic [MODE_CFG_BITS-1:0] cfg_active_i;
logic [MODE_CFG_BITS-1:0] cfg_pending_i;

logic mode_inputs_unknown;
assign mode_inputs_unknown = (^{soft_rst_i, mode_ctrl_i, cfg_active_i, cfg_pending_i}) === 1'bx;

task automatic idle_mode();
  soft_rst_i <= 1'b0;
  mode_ctrl_i <= '0;
  cfg_active_i <= '0;
  cfg_pending_i <= '0;
endtask

// Random mode entries, loaded at the start of a traffic run
task automatic random_mode_entries();
  cfg_active_i  <= random_bits(MODE_CFG_BITS);
  cfg_pending_i <= random_bits(MODE_CFG_BITS);
endtask

// Rare soft resets and working-copy loads
task automatic random_mode_ctrl();
  soft_rst_i  <= ($urandom % 1024) == 0;
  mode_ctrl_i <= ($urandom % 256) == 0 ? MODE_CTRL_BITS'($urandom) : '0;
endtask
