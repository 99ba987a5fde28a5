# Unoptimized testbench initial blocks

# Verilator inlines every task that a timed initial block calls, so a testbench of many
# register accesses gives one coroutine of up to 100,000 lines that g++ -Os takes minutes
# on. Files that define nothing but the initial blocks are compiled at -O0, which leaves
# the design code at its usual level. They skip the precompiled header, because it was
# built with the other level.
INITIAL_DEFINED := /^[A-Za-z].*\) \{$$/ { all[FILENAME]++; if (/___eval_initial__/) initial[FILENAME]++ }
INITIAL_ONLY := END { for (name in all) if (all[name] == initial[name]) print name }
INITIAL_SOURCES := $(shell awk '$(INITIAL_DEFINED) $(INITIAL_ONLY)' $(VM_PREFIX)*.cpp)

$(INITIAL_SOURCES:.cpp=.o): override OPT_FAST := -O0
$(INITIAL_SOURCES:.cpp=.o): VK_PCH_I_FAST :=
