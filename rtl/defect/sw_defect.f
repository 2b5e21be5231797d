+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/defect/sw_defect_pkg.sv
rtl/defect/sw_defect_env.sv
rtl/defect/sw_defect_mark.sv
rtl/defect/sw_defect.sv
