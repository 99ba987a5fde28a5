# Equivalence of mutant M065 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant casts the carry in of each block to BLOCK_W - 1 bits instead of BLOCK_W + 1. The cast
# holds one bit either way and the add widens it again with zeros, so every block sum is
# unchanged. The adder holds two registers, so depth 2 decides it.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_staged_adder --keep-hierarchy
prep -top ldn_staged_adder
opt_clean

[gate]
read_slang -F rtl/ldn_core.f --top ldn_staged_adder --keep-hierarchy
prep -top ldn_staged_adder
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 2
timeout 900
engine smtbmc bitwuzla
