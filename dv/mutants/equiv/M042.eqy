# Equivalence of mutant M042 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant's leading-zero loop runs one bit past the top of each divisor. The partitions are
# left apart, so that the multipliers, which are the same on both sides, are matched rather than
# solved.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_retry_recip --allow-toplevel-iface-ports --keep-hierarchy
prep -top ldn_retry_recip
memory_map
opt_clean

[gate]
read_slang -F rtl/ldn_core.f --top ldn_retry_recip --allow-toplevel-iface-ports --keep-hierarchy
prep -top ldn_retry_recip
memory_map
opt_clean

[strategy sby]
use sby
depth 4
timeout 600
engine smtbmc bitwuzla
