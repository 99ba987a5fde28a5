# Equivalence of mutant M064 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant's block loop runs once more. That pass writes only past the end of the block sums, the
# carries and the high part, which an out-of-range write leaves untouched, so the adder's sum is
# unchanged. The adder holds two registers, so depth 2 decides it.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_staged_adder --keep-hierarchy
prep -top ldn_staged_adder
opt_clean

[gate]
read_slang -F rtl/ldn_core.f --top ldn_staged_adder --keep-hierarchy -Wno-index-oob -Wno-range-oob
prep -top ldn_staged_adder
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 2
timeout 900
engine smtbmc bitwuzla
