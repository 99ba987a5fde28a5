# Equivalence of mutant M013 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant's extra pass reads store_select one bank past its end. The banks are black boxes,
# and the pool is taken at eight entries, where the mutant line runs the same way because none
# of its loops depends on the pool size.

[gold]
read_slang -F ../../../rtl/ldn_sim.f -F ../../../rtl/ldn_core.f --top ldn_stats_tier -G POOL_ENTRIES=8 --keep-hierarchy
blackbox ldn_stats_bank*
prep -top ldn_stats_tier
memory_map
opt_clean

[gate]
read_slang -F rtl/ldn_sim.f -F rtl/ldn_core.f --top ldn_stats_tier -G POOL_ENTRIES=8 --keep-hierarchy
blackbox ldn_stats_bank*
prep -top ldn_stats_tier
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 4
timeout 600
engine smtbmc bitwuzla
