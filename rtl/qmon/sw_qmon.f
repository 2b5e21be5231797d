+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/qmon/sw_qmon_pkg.sv
rtl/common/sw_sp_ram_model.sv
rtl/common/sw_sp_ram.sv
rtl/qmon/sw_qmon_average.sv
rtl/qmon/sw_qmon_runs.sv
rtl/qmon/sw_qmon_capture.sv
rtl/qmon/sw_qmon_regs.sv
rtl/qmon/sw_qmon.sv
