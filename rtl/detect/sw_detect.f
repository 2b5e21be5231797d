+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/detect/sw_detect_pkg.sv
rtl/common/sw_word_delay.sv
rtl/detect/sw_detect_slicer.sv
rtl/detect/sw_detect_runs.sv
rtl/detect/sw_detect.sv
