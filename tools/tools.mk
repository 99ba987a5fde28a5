# Tool commands

# Commands that check-tools requires
TOOL_COMMANDS := poppy gatesyn

# Macros stay black boxes in synthesis lint
MACRO_MODELS := $(basename $(notdir $(wildcard rtl/sim/*.sv)))

# Synthesis lint of one build: $(call syn_lint,TOP,FILE_LIST)
syn_lint = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --blackbox ,$(MACRO_MODELS)) -F rtl/ldn_sim.f -F $(2)

# Slow-corner cells of regular threshold, then the macros
FLOW_HOME ?= /opt/orfs/flow
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LEF_DIR := $(FLOW_HOME)/platforms/asap7/lef
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_LIBS := $(SYNTH_CELL_LIBS) $(MACRO_MODELS:%=$(SYNTH_LIB_DIR)/%.lib)
SYNTH_LEFS := $(SYNTH_LEF_DIR)/asap7_tech_1x_201209.lef $(SYNTH_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(MACRO_MODELS:%=$(SYNTH_LEF_DIR)/%.lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EQUIV ?= 0

# Effort of the synthesis build: empty for gatesyn's default (medium). The
# sign-off of ldn_ctr_path takes high, which searches five times as long,
# because at medium it missed the clock by under 1 ps in the layout estimate.
SYNTH_EFFORT ?=
FULL_SYNTH_EFFORT := high

# The egress FIFO keeps 64 decisions of 128 bits in registers, so register arrays
# up to 8,192 bits are accepted. Anything larger must go through the RAM wrapper.
SYNTH_MEMORY_MAX_BITS := 8192

# Synthesis of one top: $(call synth_run,TOP,FILE_LIST,OUT_DIR,NAME=VALUE...)
synth_run = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_SDC=$(SDC) \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EQUIV=$(SYNTH_EQUIV) SYNTH_EFFORT=$(SYNTH_EFFORT) \
	tools/synth.sh $(1) $(2) $(3) $(4)

# Stock layout flow on a synthesized netlist: $(call pnr_run,TOP,NETLIST,WORK_DIR,NAME=VALUE...).
# The flow's own Makefile runs serially, because its stage targets break under -j.
PNR_EXE := $(shell command -v laypnr)

# The whole design leaves a few shorts on M6 after detailed route, so its
# layout runs finish_route on them and counts the violations again.
PNR_FULL_VARS := POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/route_mend.tcl
pnr_run = results=$(abspath $(3))/results/asap7/$(1)/base && mkdir -p $$results && \
	cp $(2) $$results/1_2_yosys.v && cp $(SDC) $$results/1_2_yosys.sdc && \
	$(MAKE) -j1 --no-print-directory -C $(3) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		DESIGN_NAME=$(1) WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(PNR_EXE) \
		SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(SYNTH_THREADS) \
		$(4) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish

# Equivalence of a netlist with the RTL, from the reference and stages that
# synthesis wrote under SYNTH_EQUIV=1: $(call equiv_run,TOP,SYNTH_DIR,NETLIST,WORK_DIR)
EQUIV_BUDGET_S ?= 3600
EQUIV_GOLDEN_X ?= free
equiv_run = EQUIV_LIBS='$(SYNTH_LIBS)' EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) EQUIV_THREADS=$(SYNTH_THREADS) \
	EQUIV_GOLDEN_X=$(EQUIV_GOLDEN_X) tools/equiv.sh $(1) $(2) $(3) $(4)

# Simulator threads of each run. Make and the test runners already run one simulation a
# core, and more threads a run only contend for the same cores.
SIM_THREADS ?= 1
export SIM_THREADS

# Top-level test smoke on the gate-level netlist: $(call gate_sim,FILE_LIST,SEED,START).
# START zero clears every flip-flop of the cell models at time zero, and x
# leaves them unknown, so that only the reset can make the outputs known.
GATE_THREADS ?= 3
GATE_START.zero := -initreg 0
GATE_START.x :=
gate_sim = env SIM_THREADS= tools/sim.sh run $(1) ldn_tb $(2) +test=smoke -nospecify --threads $(GATE_THREADS) \
	$(GATE_START.$(3))

# Top-level tests in the simulator: the run template of dv/tests/run_tests.py
TOP_SIM_ARGS := --simulator command \
	--run-cmd "{root}/tools/sim.sh run {list} ldn_tb {seed} +test={test} {options}" \
	--option "random_state=--two-state=random:7 --two-state-module ldn_top"
