# Stanwood-PRML timing constraints, one 80 MHz clock, for the top and for every unit laid out alone

set clk_name clk_i
set clk_period 12.5
set setup_uncertainty 0.25
# A hold check launches and captures on the same edge, so jitter drops out of it. We keep
# 0.1 ns for skew between clock branches beyond what the propagated clocks show.
set hold_uncertainty 0.1

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks $clk_name]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks $clk_name]

# Early data paths are taken 10 % faster, which is the hold margin on top of the uncertainty.
# The flow's fixed 0.2 ns repair margin asked for a buffer on nearly every enabled flop,
# whose own Q to D loop has about 0.11 ns of slack at the fast corner, and ran into the
# resizer's buffer limit.
set_timing_derate -early -data 0.9

# Block ports, in ns after the clock edge at the block boundary
set block_input_max 2.5
set block_input_min 0.5
set block_output_max 2.5
set block_output_min 0.0

# Every unit output has a share, the time after the edge by which its driver must have it
# valid, and every receiver sees it arrive at that time. The uncertainty is paid at the
# receiver, so the two halves of a connection add up to the period less the uncertainty.
# Outputs of a flop, or of a flop through a small multiplexer, take register_share.
set register_share 2.5

# The detector select and the disagreement count sit in the top between units and are
# timed by neither, so their receivers see glue_delay on top of the driver's share.
set glue_delay 1.0
set glue_share [expr {$register_share + $glue_delay}]

# The monitor's request leaves sw_regs from flops. Its answer runs from the capture RAM
# through the read multiplexer of sw_qmon, and sw_regs only registers it, so it may come late.
set qmon_req_share $register_share
set qmon_rsp_share 10.0

# Outputs that the mode inputs reach through logic in the same clock
set decision_share 4.0
set switch_req_share 3.5

# Outputs that only the status flops of sw_regs take, such as the NCO period, which leaves
# sw_interp through the period product
set status_share 10.0

# Every unit output holds its old value until hold_share after the edge and every unit
# input relies on it. An output straight from a flop reaches its port about 0.37 ns after
# the edge at the fast corner, so a larger value asks for a hold buffer on most outputs,
# and detailed routing can still undo them.
set hold_share 0.3

# Every data port must be named exactly once in the tables below
set budgeted {}

proc port_bus {name} {
  set ports [get_ports -quiet -regexp "${name}(\\\[\[0-9\]+\\\])?"]
  if {[llength $ports] == 0} {
    error "constraints.sdc: no port $name in [current_design]"
  }
  if {[lsearch -exact $::budgeted $name] >= 0} {
    error "constraints.sdc: port $name of [current_design] has two budgets"
  }
  lappend ::budgeted $name
  return $ports
}

proc block_inputs {names} {
  foreach name $names {
    set ports [port_bus $name]
    set_input_delay -max $::block_input_max -clock $::clk_name $ports
    set_input_delay -min $::block_input_min -clock $::clk_name $ports
    set_driving_cell -lib_cell sg13g2_buf_4 -pin X $ports
  }
}

proc block_outputs {names} {
  foreach name $names {
    set ports [port_bus $name]
    set_output_delay -max $::block_output_max -clock $::clk_name $ports
    set_output_delay -min $::block_output_min -clock $::clk_name $ports
    set_load 0.01 $ports
  }
}

proc unit_inputs {share names} {
  foreach name $names {
    set ports [port_bus $name]
    set_input_delay -max $share -clock $::clk_name $ports
    set_input_delay -min $::hold_share -clock $::clk_name $ports
    set_driving_cell -lib_cell sg13g2_buf_4 -pin X $ports
  }
}

proc unit_outputs {share names} {
  set max_delay [expr {$::clk_period - $::setup_uncertainty - $share}]
  set min_delay [expr {$::hold_uncertainty - $::hold_share}]
  foreach name $names {
    set ports [port_bus $name]
    set_output_delay -max $max_delay -clock $::clk_name $ports
    set_output_delay -min $min_delay -clock $::clk_name $ports
    set_load 0.01 $ports
  }
}

# Mode inputs of every datapath unit, all from registers of sw_regs
set mode_inputs {rst_ni soft_rst_i mode_ctrl_i cfg_active_i cfg_pending_i}

switch -exact -- [current_design] {
  sw_prml_top {
    block_inputs {rst_ni adc_valid_i adc_data_i m_axis_tready_i psel_i penable_i pwrite_i
      paddr_i pwdata_i pstrb_i pprot_i}
    block_outputs {m_axis_tvalid_o m_axis_tdata_o m_axis_tuser_o m_axis_tlast_o prdata_o
      pready_o pslverr_o irq_o}
  }
  sw_regs {
    block_inputs {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}
    block_outputs {prdata_o pready_o pslverr_o irq_o}
    unit_inputs $register_share {rst_ni}
    unit_inputs $status_share {status_i}
    unit_inputs $glue_share {events_i}
    unit_inputs $qmon_rsp_share {qmon_rsp_i}
    unit_outputs $register_share {mode_ctrl_o cfg_active_o cfg_pending_o adapt_ctrl_o}
    unit_outputs $qmon_req_share {qmon_req_o}
  }
  sw_qmon {
    block_inputs {adc_i}
    unit_inputs $register_share {rst_ni fe_i interp_i eq_i detect_i phase_err_i margin_i
      defect_start_i lock_lost_i slip_i}
    unit_inputs $qmon_req_share {reg_req_i}
    unit_outputs $register_share {capture_done_o}
    unit_outputs $qmon_rsp_share {reg_rsp_o}
  }
  sw_out_fifo {
    block_inputs {m_axis_tready_i}
    block_outputs {m_axis_tvalid_o m_axis_tdata_o m_axis_tuser_o m_axis_tlast_o}
    unit_inputs $register_share {rst_ni dp_reset_i in_valid_i in_word_i}
    unit_outputs $register_share {overflow_o}
  }
  sw_front_end {
    block_inputs {adc_i}
    unit_inputs $register_share [concat $mode_inputs {fe_switch_i}]
    unit_outputs $register_share {sample_o clip_o}
  }
  sw_interp {
    unit_inputs $register_share [concat $mode_inputs {sample_i nco_ctrl_i}]
    unit_inputs $switch_req_share {switch_req_i}
    unit_outputs $register_share {switch_ack_o fe_switch_o bit_word_o nco_index_o clamp_o}
    unit_outputs $status_share {period_o}
  }
  sw_defect {
    unit_inputs $register_share [concat $mode_inputs {bit_word_i}]
    unit_inputs $glue_share {detect_i}
    unit_outputs $register_share {defect_o detect_o envelope_mid_o defect_mark_o}
  }
  sw_asym {
    unit_inputs $register_share [concat $mode_inputs {adapt_ctrl_i defect_i lock_state_i
      reinit_i envelope_mid_i bit_word_i}]
    unit_inputs $decision_share {decision_i}
    unit_outputs $register_share {corrected_o limited_o}
    unit_outputs $status_share {baseline_o}
  }
  sw_detect {
    unit_inputs $register_share [concat $mode_inputs {bit_word_i lock_state_i}]
    unit_outputs $register_share {detect_o rll_corrections_o}
    unit_outputs $decision_share {decision_o}
  }
  sw_timing_loop {
    unit_inputs $register_share [concat $mode_inputs {sync_i frame_lost_i restart_i hold_req_i
      mark_valid_i mark_index_i defect_mark_i}]
    unit_inputs $decision_share {decision_i}
    unit_outputs $register_share {nco_ctrl_o lock_state_o freq_o lock_acquired_o lock_lost_o
      hold_expired_o acq_restart_o phase_err_o residual_o word_kind_valid_o word_kind_o}
  }
  sw_adeq {
    unit_inputs $register_share [concat $mode_inputs {adapt_ctrl_i defect_i bit_word_i
      reinit_i}]
    unit_inputs $decision_share {decision_i}
    unit_outputs $register_share {eq_word_o error_o tap_o}
  }
  sw_viterbi {
    unit_inputs $register_share [concat $mode_inputs {adapt_ctrl_i defect_i reinit_i
      eq_word_i}]
    unit_outputs $register_share {detect_o margin_o error_o levels_o}
  }
  sw_lqc {
    unit_inputs $register_share [concat $mode_inputs {detect_i defect_mark_i adapt_ctrl_i
      residual_i adeq_error_i branch_error_i}]
    unit_inputs $decision_share {decision_i}
    unit_outputs $register_share {verdict_o reinit_o restart_o quality_fail_o
      quality_reinit_o quality_restart_o quality_ok_o}
  }
  sw_framer {
    unit_inputs $register_share [concat $mode_inputs {detect_i word_kind_valid_i word_kind_i
      verdict_i nco_index_i switch_ack_i}]
    unit_outputs $register_share {out_valid_o out_word_o sync_o frame_locked_o frame_confirmed_o
      sync_found_o sync_inserted_o frame_lost_o slip_o switch_done_o}
    unit_outputs $switch_req_share {switch_req_o}
  }
  default {
    error "constraints.sdc: no port budgets for [current_design]"
  }
}

# Check
foreach port [concat [all_inputs] [all_outputs]] {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  if {$name ne "clk_i" && [lsearch -exact $budgeted $name] < 0} {
    error "constraints.sdc: port $name of [current_design] has no budget"
  }
}
