# OpenROAD flow for one Stanwood-PRML unit: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/orfs/config.mk DESIGN_NAME=sw_front_end

SW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= sw_front_end
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export FILELIST ?= $(firstword $(wildcard $(SW_ROOT)/rtl/*/$(DESIGN_NAME).f))

# Sources from the unit's file list, whose paths are relative to the repository root
SW_FILELIST_ABS := $(abspath $(FILELIST))
export VERILOG_FILES = $(addprefix $(SW_ROOT)/,$(shell grep -v -e '^+' -e '^//' -e '^[[:space:]]*$$' $(SW_FILELIST_ABS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(SW_ROOT)/,$(patsubst +incdir+%,%,$(shell grep '^+incdir+' $(SW_FILELIST_ABS))))
export SDC_FILE = $(SW_ROOT)/syn/constraints.sdc

# Yosys with the slang front end. Without -noabc the generic pass maps adders to slow chains,
# and without -booth every multiplier becomes a shift-and-add array several times larger.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -booth

# Capture buffer macro, for every design whose file list holds the RAM wrapper
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM = RM_IHPSG13_1P_1024x32_c2_bm_bist
ifneq ($(filter %/sw_sp_ram.sv,$(VERILOG_FILES)),)
export VERILOG_DEFINES += -D SW_SRAM_MACRO
export ADDITIONAL_LEFS += $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_GDS += $(SRAM_DIR)/gds/$(SRAM).gds
export ADDITIONAL_SLOW_LIBS += $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS += $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS += $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export PDN_TCL = $(SW_ROOT)/syn/orfs/pdn_macro.tcl
# Detailed routing takes about 0.11 ns of hold slack from the macro's address and data-in
# pins after the last hold repair, so these designs repair hold to 0.1 ns
export HOLD_SLACK_MARGIN ?= 0.1
endif

# ABC's speed mapping leaves about half the cells as buffers, and the floorplan repair
# only takes out those on failing paths, so every one of them is removed first
export REMOVE_ABC_BUFFERS = 1

# Corners and hold margin
export CORNERS = slow fast
export HOLD_SLACK_MARGIN ?= 0.05
export SETUP_SLACK_MARGIN ?= 0.0

# Floorplan, the ring sits 20 um inside the die
export CORE_UTILIZATION ?= 40
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Global routing with reserved capacity on the lower layers
export FASTROUTE_TCL = $(SW_ROOT)/syn/orfs/fastroute.tcl
