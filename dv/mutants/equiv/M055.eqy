# Equivalence of mutant M055 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The extra group of each level reads and writes only flags past the groups that the next level
# joins, so the compare's output is unchanged. The compare has no state, so depth 1 decides it.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_gate_compare --keep-hierarchy
prep -top ldn_gate_compare
opt_clean

[gate]
read_slang -F rtl/ldn_core.f --top ldn_gate_compare --keep-hierarchy -Wno-index-oob -Wno-range-oob
prep -top ldn_gate_compare
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 1
timeout 900
engine smtbmc bitwuzla
