# Loden-RL build and checks

TOP := ldn_top
BUILDS := ldn ldn_1tier ldn_no_event ldn_no_stats
MODELS := $(basename $(notdir $(wildcard dv/model/*.m)))
MODEL_TIMEOUT := 300
CHECK := dv/scripts/check.sh
SUMMARY := dv/scripts/summary.sh

# Builds and models take make's own job count (make -j2), or one job without -j
JOBS = $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),1)

include tools/tools.mk
include dv/tests.mk

TESTS := $(sort $(patsubst TEST.%,%,$(filter TEST.%,$(.VARIABLES))))

VERILATOR_LINT := $(BUILDS:%=lint-verilator-%)
SLANG_LINT := $(BUILDS:%=lint-slang-%)
ELAB_RUNS := $(BUILDS:%=elab-%)
IO_PATH_RUNS := $(BUILDS:%=io-paths-%)
SIM_RUNS := $(TESTS:%=test-sim-%)
VERILATOR_RUNS := $(TESTS:%=test-verilator-%)
MODEL_RUNS := $(MODELS:%=model-%)
FRESH := fresh-lint fresh-test fresh-elab fresh-model

.PHONY: all lint test elab model mutants clean check-tools print-test print-top-sim-args $(FRESH)
.PHONY: lint-regs lint-sim-rows $(VERILATOR_LINT) $(SLANG_LINT) $(ELAB_RUNS) $(IO_PATH_RUNS) $(SIM_RUNS) \
	$(VERILATOR_RUNS) $(MODEL_RUNS) io-paths-planted

all: lint test elab

# Lint every shipped build with Verilator and slang
lint: $(VERILATOR_LINT) $(SLANG_LINT) lint-regs lint-sim-rows
	@$(SUMMARY) lint

# Register header and testbench map against the register tables of the specification
lint-regs: | fresh-lint
	@$(CHECK) lint regs -- python3 dv/scripts/check_regs.py

# Every top-level test, every build and every option set keeps a row marked sim, and every row
# marked regress repeats a build and option set that CI runs
lint-sim-rows: | fresh-lint
	@$(CHECK) lint sim-rows -- python3 dv/tests/run_tests.py --check-tag sim

$(VERILATOR_LINT): lint-verilator-%: | fresh-lint
	@$(CHECK) lint verilator-$* -- verilator --lint-only -Wall syn/lint_waivers.vlt \
		-F rtl/ldn_sim.f -F rtl/$*.f --top-module $(TOP)

$(SLANG_LINT): lint-slang-%: | fresh-lint
	@$(CHECK) lint slang-$* -- slang -Wextra -Werror -F syn/lint_waivers_slang.f \
		-F rtl/ldn_sim.f -F rtl/$*.f --top $(TOP)

# Run every registered test in the simulator and under Verilator, the long top-level runs first
test: test-top-verilator test-top-sim $(VERILATOR_RUNS) $(SIM_RUNS)
	@$(SUMMARY) test

# Top-level tests of dv/tests/tests.list, each build compiled once per simulator. Verilator takes
# every row but those marked regress, and the simulator the rows marked sim, unless
# TOP_VERILATOR_ROWS and TOP_SIM_ROWS are emptied.
TOP_JOBS ?= $(JOBS)
TOP_RUNNER = python3 dv/tests/run_tests.py --jobs $(TOP_JOBS)
TOP_SIM_ROWS ?= --tagged sim
TOP_VERILATOR_ROWS ?= --skip-tagged regress

# Make test holds one core a job. The two top-level runners start together, each in one job of
# make, and take further jobs from make's jobserver whenever one is free, so that neither waits
# on a core that the other has finished with. A unit build takes one job.
UNIT_BUILD_JOBS ?= $(JOBS)
test: UNIT_BUILD_JOBS = 1
.PHONY: test-top-sim test-top-verilator test-verilator coverage-stamp

test-top-sim: | fresh-test
	@$(TOP_RUNNER) --out build/dv/sim $(TOP_SIM_ARGS) $(TOP_SIM_ROWS) --results build/results/test/top.sim.res || \
		test -s build/results/test/top.sim.res || echo "FAIL test top-runner sim" >build/results/test/top.sim.res

# The Verilator runs always collect coverage, so make coverage needs no runs of its own
test-top-verilator: | fresh-test coverage-stamp
	@$(TOP_RUNNER) --out build/coverage/top --build-jobs $(TOP_JOBS) --coverage $(TOP_VERILATOR_ROWS) \
		--results build/results/test/top.verilator.res || test -s build/results/test/top.verilator.res || \
		echo "FAIL test top-runner verilator" >build/results/test/top.verilator.res

test-verilator: test-top-verilator $(VERILATOR_RUNS)
	@$(SUMMARY) test

coverage-stamp:
	@mkdir -p build/coverage && touch build/coverage/sources.stamp

$(SIM_RUNS): test-sim-%: | fresh-test
	@dv/scripts/run_test.sh sim $* $(TEST.$*)

$(VERILATOR_RUNS): test-verilator-%: | fresh-test coverage-stamp
	@BUILD_JOBS=$(UNIT_BUILD_JOBS) dv/scripts/run_test.sh verilator $* $(TEST.$*)

# Synthesis lint of every shipped build, macros as black boxes, and the input-to-output paths
elab: $(ELAB_RUNS) $(IO_PATH_RUNS) io-paths-planted
	@$(SUMMARY) elab

$(ELAB_RUNS): elab-%: | fresh-elab
	@$(CHECK) elab $* -- $(call syn_lint,$(TOP),rtl/$*.f)

# No input may reach an output without a register between
$(IO_PATH_RUNS): io-paths-%: | fresh-elab
	@$(CHECK) elab io-paths-$* -- python3 dv/scripts/check_io_paths.py --top $(TOP) \
		--list rtl/$*.f --work build/elab/io-paths-$*

# The same check must fail on paths planted in a copy of the default build, rst_n's included
io-paths-planted: | fresh-elab
	@$(CHECK) elab io-paths-planted -- python3 dv/scripts/check_io_paths_planted.py --top $(TOP) \
		--list rtl/ldn.f --work build/elab/io-paths-planted

# Check the Murphi models, outside CI
model: $(MODEL_RUNS)
	@if [ -z "$(MODELS)" ]; then echo "no models in dv/model"; else $(SUMMARY) model; fi

$(MODEL_RUNS): model-%: | fresh-model
	@$(CHECK) model $* -- sh -c 'rumur --threads $(JOBS) --output build/model/$*.c dv/model/$*.m && \
		cc -O2 -mcx16 -o build/model/$* build/model/$*.c -lpthread && \
		{ timeout $(MODEL_TIMEOUT) build/model/$*; status=$$?; \
		[ $$status -ne 124 ] || echo "timed out after $(MODEL_TIMEOUT) s"; exit $$status; }'

# Run every formal proof, failing on a proof that fails or stays undecided. The longest proofs
# start first, so that the short ones fill the cores at the end instead of a long one running
# alone. The order follows the solver times of the last two-core CI run.
PROOFS_FIRST := ldn_ctr_path_bucket ldn_ctr_path_count ldn_csr_decoder ldn_retry_recip ldn_event \
	ldn_ctr_bank
ALL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
PROOFS := $(filter $(ALL_PROOFS),$(PROOFS_FIRST)) $(filter-out $(PROOFS_FIRST),$(ALL_PROOFS))
.PHONY: formal fresh-formal $(PROOFS:%=formal-%)

formal: $(PROOFS:%=formal-%)
	@$(SUMMARY) formal

$(PROOFS:%=formal-%): formal-%: | fresh-formal
	@$(CHECK) formal $* -- sby -f --prefix build/formal/$* dv/formal/$*.sby

fresh-formal:
	@rm -rf build/results/formal

# Apply every row of the mutant table
mutants:
	@dv/mutants/run.sh

# Full regression outside CI: the CI targets with every top-level row in both simulators.
# Each target runs even after a failure, and the verdicts are counted once at the end.
REGRESS_TARGETS := lint test elab coverage formal mutants
.PHONY: regress

regress:
	@rm -rf build/results
	@for target in $(REGRESS_TARGETS); do \
		echo "== make $$target"; start=$$(date +%s); \
		if ! $(MAKE) -s --no-print-directory TOP_SIM_ROWS= TOP_VERILATOR_ROWS= $$target && \
			! grep -qs '^FAIL' build/results/$$target/*.res; then \
			mkdir -p build/results/regress; echo "FAIL regress make-$$target" >build/results/regress/make-$$target.res; \
		fi; \
		echo "== make $$target took $$(( $$(date +%s) - start )) s"; \
	done
	@$(SUMMARY) regress $(REGRESS_TARGETS)

# Compare the admission rules with their exact forms, outside CI
.PHONY: accuracy
accuracy:
	@python3 dv/accuracy/sliding_accuracy.py --seed 1
	@python3 dv/accuracy/bucket_accuracy.py --seed 1
	@python3 dv/accuracy/retry_accuracy.py --seed 1

# Line and branch coverage and cover points of every registered test under Verilator
COVERAGE_INVENTORIES := $(BUILDS:%=coverage-inventory-%)
.PHONY: coverage coverage-databases fresh-coverage $(COVERAGE_INVENTORIES)

coverage: coverage-databases $(COVERAGE_INVENTORIES)
	@$(CHECK) coverage report -- python3 dv/scripts/coverage.py build/coverage
	@cat build/coverage/report.txt; $(SUMMARY) coverage

# Take the databases of make test, and run the Verilator tests again only when they are
# missing or a source changed since
coverage-databases: | fresh-coverage
	@if dv/scripts/coverage_fresh.sh $(TESTS); then echo "coverage: databases of make test are current"; \
	else $(MAKE) --no-print-directory test-verilator; fi

# The points of each shipped build come from the first database of its top-level runs under
# make test, kept whether the run passed or not, so that code no test reaches still counts. The
# test build holds the same design, and Verilator writes every point of it, hit or not.
INVENTORY_BUILD = $(or $(patsubst ldn_%,%,$(filter ldn_%,$*)),default)

$(COVERAGE_INVENTORIES): coverage-inventory-%: coverage-databases | fresh-coverage
	@$(CHECK) coverage inventory-$* -- grep -q "rtl/" build/coverage/top/inventory/$(INVENTORY_BUILD).dat

fresh-coverage:
	@rm -rf build/results/coverage

$(FRESH): fresh-%:
	@rm -rf build/results/$*

check-tools:
	@missing=0; for tool in verilator verilator_coverage slang sby eqy yosys python3 $(TOOL_COMMANDS); do \
		command -v $$tool >/dev/null || { echo "missing: $$tool"; missing=1; }; done; exit $$missing

# Synthesis and layout, outside CI
SDC := syn/ldn_top.sdc
SYNTH_DIR ?= build/synth
PNR_DIR ?= build/pnr
PNR_THREADS ?= 3
SYNTH_CTR_ENTRIES := 65536
PNR_CTR_ENTRIES := 8192
UNIT_FILES ?= rtl/ldn_core.f
UNIT_PARAMS ?=

# Units that sign off the design, with the parameters that differ from their
# defaults. ldn_fifo at 64 x 128 bits is the egress queue of the top level.
PNR_UNITS := ldn_ingress ldn_classify ldn_policy ldn_ctr_bank ldn_ctr_path ldn_event ldn_stats \
	ldn_csr ldn_fifo
PNR_PARAMS.ldn_ctr_bank := CTR_ENTRIES=$(PNR_CTR_ENTRIES)
PNR_PARAMS.ldn_fifo := WIDTH=128 DEPTH=64

.PHONY: synth synth-unit pnr pnr-full gate fresh-gate

# Synthesize the default build at full size, slow corner. At the default effort
# it missed the clock by 5 ps in the layout estimate, in the interpolation.
synth: SYNTH_EFFORT = $(FULL_SYNTH_EFFORT)
synth:
	@$(call synth_run,$(TOP),rtl/ldn.f,$(SYNTH_DIR)/$(TOP),CTR_ENTRIES=$(SYNTH_CTR_ENTRIES))

# Synthesize one module alone: make synth-unit UNIT=ldn_commit
synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=MODULE [UNIT_PARAMS='NAME=VALUE ...']"; exit 2; }
	@$(call synth_run,$(UNIT),$(UNIT_FILES),$(SYNTH_DIR)/$(UNIT),$(UNIT_PARAMS))

# Sign off every unit, or one with UNIT=name
PNR_SELECTED = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

pnr: $(PNR_SELECTED:%=pnr-unit-%)
	@for unit in $(PNR_SELECTED); do \
		echo "$$unit:"; cat $(PNR_DIR)/$$unit/synth/summary.txt $(PNR_DIR)/$$unit/equiv/verdict.txt \
			$(PNR_DIR)/$$unit/reports/asap7/$$unit/base/corners.txt 2>/dev/null | \
			grep -E '^(cells|macros|estimate_slack_ps|equiv|WC|BC|unrouted|router)' | sed 's/^/    /'; \
	done
	@$(SUMMARY) $(PNR_SELECTED:%=pnr/%)

# Run one sign-off step and record its verdict: $(call pnr_step,UNIT,STEP,COMMAND,STEP_BEFORE)
pnr_step = result=build/results/pnr/$(1)/$(2).res; log=$(PNR_DIR)/$(1)/$(2).log; \
	if [ -n "$(4)" ] && ! grep -qs '^PASS' build/results/pnr/$(1)/$(4).res; then \
		echo "FAIL pnr/$(1) $(2)" >$$result; echo "FAIL pnr/$(1) $(2) (not run, $(4) failed)"; \
	else \
		echo "pnr/$(1): $(2) started, log in $$log"; start=$$(date +%s); \
		if ( $(3) ) >$$log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
		echo "$$verdict pnr/$(1) $(2)" >$$result; \
		echo "$$verdict pnr/$(1) $(2) ($$(($$(date +%s) - start)) s)"; \
		[ $$verdict = PASS ] || tail -n 15 $$log | sed 's/^/    /'; \
	fi

# Synthesize, lay out, check the corners and prove the routed netlist equal
# to the RTL. A failed step fails the unit but lets the other units run on.
# The counter path holds the retry unit, and at the default effort its
# synthesis misses the clock in the layout estimate, in the interpolation
pnr-unit-ldn_ctr_path: SYNTH_EFFORT = $(FULL_SYNTH_EFFORT)
pnr-unit-%: SYNTH_THREADS = $(PNR_THREADS)
pnr-unit-%: SYNTH_EQUIV = 1
pnr-unit-%:
	@rm -rf $(PNR_DIR)/$* build/results/pnr/$* && mkdir -p $(PNR_DIR)/$* build/results/pnr/$*
	@$(call pnr_step,$*,synth,$(call synth_run,$*,$(UNIT_FILES),$(PNR_DIR)/$*/synth,$(if $(UNIT_PARAMS),$(UNIT_PARAMS),$(PNR_PARAMS.$*))))
	@$(call pnr_step,$*,layout,$(call pnr_run,$*,$(PNR_DIR)/$*/synth/$*.v,$(PNR_DIR)/$*),synth)
	@$(call pnr_step,$*,corners,syn/corner_check.sh $(PNR_DIR)/$*/reports/asap7/$*/base/corners.txt,layout)
	@$(call pnr_step,$*,equiv,$(call equiv_run,$*,$(PNR_DIR)/$*/synth,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/equiv),layout)

# Lay out the whole default build at layout size; it stops when the synthesis
# estimate misses the clock
pnr-full: SYNTH_THREADS = $(PNR_THREADS)
pnr-full:
	@rm -rf $(PNR_DIR)/$(TOP)
	@$(call synth_run,$(TOP),rtl/ldn.f,$(PNR_DIR)/$(TOP)/synth,CTR_ENTRIES=$(PNR_CTR_ENTRIES))
	@$(call pnr_run,$(TOP),$(PNR_DIR)/$(TOP)/synth/$(TOP).v,$(PNR_DIR)/$(TOP),$(PNR_FULL_VARS))
	@syn/corner_check.sh $(PNR_DIR)/$(TOP)/reports/asap7/$(TOP)/base/corners.txt

# Gate-level runs of the top-level test smoke on the synthesized default build
GATE_DIR := build/gate
GATE_NETLIST := $(PNR_DIR)/$(TOP)/synth/$(TOP).v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
RTL_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv)

gate: $(GATE_NETLIST) | fresh-gate
	@mkdir -p $(GATE_DIR)
	@sed '0,/^module $(TOP)(/s//module $(TOP)_netlist(/' $(GATE_NETLIST) >$(GATE_DIR)/$(TOP)_netlist.v
	@{ echo "+define+LDN_GATE_CTR_ENTRIES=$(PNR_CTR_ENTRIES)"; echo "-GCTR_ENTRIES=$(PNR_CTR_ENTRIES)"; \
		for file in $(GATE_CELL_MODELS); do echo "-v $$file"; done; \
		echo "$(abspath $(GATE_DIR))/$(TOP)_netlist.v"; echo "-F $(CURDIR)/dv/gate/ldn_gate.f"; \
	} >$(GATE_DIR)/gate.f
	@$(CHECK) gate smoke-zero -- $(call gate_sim,$(GATE_DIR)/gate.f,1,zero)
	@$(CHECK) gate smoke-x -- $(call gate_sim,$(GATE_DIR)/gate.f,1,x)
	@$(SUMMARY) gate

# Reuse the netlist of pnr-full unless the RTL is newer. A missed clock
# (exit 3) still leaves a netlist that a zero-delay run can use.
$(GATE_NETLIST): SYNTH_THREADS = $(PNR_THREADS)
$(GATE_NETLIST): $(RTL_SOURCES)
	@$(call synth_run,$(TOP),rtl/ldn.f,$(PNR_DIR)/$(TOP)/synth,CTR_ENTRIES=$(PNR_CTR_ENTRIES)); \
		status=$$?; [ $$status -eq 0 ] || [ $$status -eq 3 ]

fresh-gate:
	@rm -rf build/results/gate

# Print a test's registration: file list, top and seeds
print-test:
	@echo $(TEST.$(T))

# Print the top-level runner's options for the simulator
print-top-sim-args:
	@echo '$(TOP_SIM_ARGS)'

clean:
	rm -rf build
