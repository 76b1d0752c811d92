# Ledger-MLI OpenROAD flow configuration, IHP SG13G2

export DESIGN_NAME = ldg_top
export DESIGN_NICKNAME = ldg
export PLATFORM = ihp-sg13g2

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export VERILOG_FILES = $(shell sed -e 's|^rtl/|$(RTL_DIR)/|' $(RTL_DIR)/ldg.f)
export SDC_FILE = $(SYN_DIR)/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Build parameters, given as LANES=8,VCS=8
comma := ,
export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(comma), ,$(SYNTH_PARAMS)))

# Every SRAM macro the RAM wrappers can choose
SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MACROS = RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
         RM_IHPSG13_1P_512x32_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
         RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
         RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist \
         RM_IHPSG13_2P_1024x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(MACROS),$(SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MACROS),$(SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MACROS),$(SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(MACROS),$(SRAM)/lib/$(m)_typ_1p20V_25C.lib)

export CORNERS = slow fast
# Hold is repaired on global-route parasitics, and no later stage repairs it.
# The margin is for the hold slack lost between those and the extracted
# routed parasitics. That loss has reached 0.27 ns at an SRAM write (slow
# corner). At output ports (fast corner) it has reached 0.53 ns, where the
# estimate overstates the clock tree's insertion delay, so the outputs get a
# larger margin of their own during that repair.
export HOLD_SLACK_MARGIN = 0.4
export OUTPUT_HOLD_MARGIN = 0.6
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/output_hold_lower.tcl
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/output_hold_restore.tcl
# Hold delay cells added with that margin have cost setup on the receive
# queue's paths, so setup is repaired with a margin as well.
export SETUP_SLACK_MARGIN = 0.2

# Layout
export CORE_UTILIZATION = 35
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.6
export MACRO_PLACE_HALO = 20 20
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* -exclude left:0-470 -exclude left:2000-2262 \
                        -exclude right:0-470 -exclude right:2000-2262
ifeq ($(SYNTH_PARAMS),LANES=1$(comma)VCS=1)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
endif
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export POST_PDN_TCL = $(SYN_DIR)/pdn_check.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_report.tcl
# Fill without decap cells. The filler is placed after detailed routing, and a
# decap cell's Metal1 then comes within 0.18 um of the router's Via1 landing
# pad on the next cell's pin, which fails the kit's Metal1 space rule (M1.b).
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
