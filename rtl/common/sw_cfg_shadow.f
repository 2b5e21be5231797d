+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/common/sw_cfg_shadow.sv
