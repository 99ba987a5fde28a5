# Tool commands

# Commands that check-tools requires
TOOL_COMMANDS := poppy gatesyn

# Macros stay black boxes in synthesis lint
MACRO_MODELS := $(basename $(notdir $(wildcard rtl/sim/*.sv)))

# Synthesis lint of one build: $(call syn_lint,TOP,FILE_LIST)
syn_lint = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --blackbox ,$(MACRO_MODELS)) -F rtl/ldn_sim.f -F $(2)
