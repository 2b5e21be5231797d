// Mode inputs of the unit harnesses, included in the module body

`include "sw_gate_unit.svh"

localparam int ModeCtrlW = 6;
localparam int ModeCfgW = 683;

logic soft_rst_i;
logic [ModeCtrlW-1:0] mode_ctrl_i;
logic [ModeCfgW-1:0] cfg_active_i;
logic [ModeCfgW-1:0] cfg_pending_i;

task automatic idle_mode();
  soft_rst_i <= 1'b0;
  mode_ctrl_i <= '0;
  cfg_active_i <= '0;
  cfg_pending_i <= '0;
endtask

// Random mode entries, loaded at the start of a traffic run
task automatic random_mode_entries();
  cfg_active_i  <= random_bits(ModeCfgW);
  cfg_pending_i <= random_bits(ModeCfgW);
endtask

// Rare soft resets and working-copy loads
task automatic random_mode_ctrl();
  soft_rst_i  <= ($urandom % 1024) == 0;
  mode_ctrl_i <= ($urandom % 256) == 0 ? ModeCtrlW'($urandom) : '0;
endtask
