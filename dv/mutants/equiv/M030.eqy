# Equivalence of mutant M030 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The pool is taken at eight entries, where every loop of the mutant line runs the same way. The
# matched signals are collected into one partition, to avoid a proof run for every bit.

[gold]
read_slang ../../../rtl/pkg/ldn_pkg.sv ../../../rtl/ctr/ldn_ctr_wb_pool.sv --top ldn_ctr_wb_pool -G POOL_ENTRIES=8
prep -top ldn_ctr_wb_pool
memory_map
opt_clean

[gate]
read_slang rtl/pkg/ldn_pkg.sv rtl/ctr/ldn_ctr_wb_pool.sv --top ldn_ctr_wb_pool -G POOL_ENTRIES=8
prep -top ldn_ctr_wb_pool
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 4
timeout 600
engine smtbmc bitwuzla
