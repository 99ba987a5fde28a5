# Loden-RL build and checks

TOP := ldn_top
BUILDS := ldn ldn_1tier ldn_no_event ldn_no_stats
MODELS := $(basename $(notdir $(wildcard dv/model/*.m)))
MODEL_TIMEOUT := 300
CHECK := dv/scripts/check.sh
SUMMARY := dv/scripts/summary.sh

include tools/tools.mk
include dv/tests.mk

TESTS := $(sort $(patsubst TEST.%,%,$(filter TEST.%,$(.VARIABLES))))

VERILATOR_LINT := $(BUILDS:%=lint-verilator-%)
SLANG_LINT := $(BUILDS:%=lint-slang-%)
ELAB_RUNS := $(BUILDS:%=elab-%)
SIM_RUNS := $(TESTS:%=test-sim-%)
VERILATOR_RUNS := $(TESTS:%=test-verilator-%)
MODEL_RUNS := $(MODELS:%=model-%)
FRESH := fresh-lint fresh-test fresh-elab fresh-model

.PHONY: all lint test elab model mutants clean check-tools print-test $(FRESH)
.PHONY: $(VERILATOR_LINT) $(SLANG_LINT) $(ELAB_RUNS) $(SIM_RUNS) $(VERILATOR_RUNS) $(MODEL_RUNS)

all: lint test elab

# Lint every shipped build with Verilator and slang
lint: $(VERILATOR_LINT) $(SLANG_LINT)
	@$(SUMMARY) lint

$(VERILATOR_LINT): lint-verilator-%: | fresh-lint
	@$(CHECK) lint verilator-$* -- verilator --lint-only -Wall syn/lint_waivers.vlt \
		-F rtl/ldn_sim.f -F rtl/$*.f --top-module $(TOP)

$(SLANG_LINT): lint-slang-%: | fresh-lint
	@$(CHECK) lint slang-$* -- slang -Wextra -Werror -F syn/lint_waivers_slang.f \
		-F rtl/ldn_sim.f -F rtl/$*.f --top $(TOP)

# Run every registered test in the simulator and under Verilator
test: $(SIM_RUNS) $(VERILATOR_RUNS)
	@$(SUMMARY) test

$(SIM_RUNS): test-sim-%: | fresh-test
	@dv/scripts/run_test.sh sim $* $(TEST.$*)

$(VERILATOR_RUNS): test-verilator-%: | fresh-test
	@dv/scripts/run_test.sh verilator $* $(TEST.$*)

# Synthesis lint of every shipped build, macros as black boxes
elab: $(ELAB_RUNS)
	@$(SUMMARY) elab

$(ELAB_RUNS): elab-%: | fresh-elab
	@$(CHECK) elab $* -- $(call syn_lint,$(TOP),rtl/$*.f)

# Check the Murphi models, outside CI
model: $(MODEL_RUNS)
	@if [ -z "$(MODELS)" ]; then echo "no models in dv/model"; else $(SUMMARY) model; fi

$(MODEL_RUNS): model-%: | fresh-model
	@$(CHECK) model $* -- sh -c 'rumur --output build/model/$*.c dv/model/$*.m && \
		cc -O2 -mcx16 -o build/model/$* build/model/$*.c -lpthread && \
		{ timeout $(MODEL_TIMEOUT) build/model/$*; status=$$?; \
		[ $$status -ne 124 ] || echo "timed out after $(MODEL_TIMEOUT) s"; exit $$status; }'

# Apply every row of the mutant table
mutants:
	@dv/mutants/run.sh

$(FRESH): fresh-%:
	@rm -rf build/results/$*

check-tools:
	@missing=0; for tool in verilator slang $(TOOL_COMMANDS); do \
		command -v $$tool >/dev/null || { echo "missing: $$tool"; missing=1; }; done; exit $$missing

# Print a test's registration: file list, top and seeds
print-test:
	@echo $(TEST.$(T))

clean:
	rm -rf build
