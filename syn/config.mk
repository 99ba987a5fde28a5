# Loden-RL layout settings for the ASAP7 platform

export PLATFORM = asap7
export DESIGN_NAME ?= ldn_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(dir $(DESIGN_CONFIG))ldn_top.sdc

# Macros of the RAM wrapper
LDN_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(LDN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LDN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
#
# Macros take most of the area, so the core is packed tight to keep the clock
# tree short. At 40% the tree of ldn_policy reached 962 ps, with 414 ps of skew
# to the macro clock pins.
export CORE_UTILIZATION ?= 65
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.72
export MACRO_PLACE_HALO = 2 2

# Repair hold in ldn_policy and in the whole design to 15 ps, because at zero
# margin the static macro data pins of the policy lookup, fed from registers
# beside them, miss hold at BC (by 3 ps in the unit, by 10.9 ps in the whole
# design). At 25 ps the whole design took 34,902 hold buffers at its clock
# tree and its global route overflowed.
#
# ldn_ingress takes the same margin. It passes the policy results to its
# front-end outputs as wires, which the minimum port budgets ask to delay by
# 40 ps, and at zero margin the detailed route took back 14 ps of what the
# hold repair had bought there.
ifneq ($(filter $(DESIGN_NAME),ldn_ingress ldn_policy ldn_top),)
export HOLD_SLACK_MARGIN ?= 15
endif

# Handshake pins of the whole design on one edge, next to each other, the time
# gate registers fixed beside the timestamp pins, and less of M6 in global route
ifeq ($(DESIGN_NAME),ldn_top)
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))ldn_top_io.tcl
export PRE_GLOBAL_PLACE_TCL = $(dir $(DESIGN_CONFIG))ldn_top_gate_place.tcl
export FASTROUTE_TCL = $(dir $(DESIGN_CONFIG))ldn_top_route.tcl
endif

# Slack per corner and open nets after the final report
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
