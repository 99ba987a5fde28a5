# Equivalence of mutant M003 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The register block, the slot sequencer and the tier keys are held as black boxes, because the
# mutant line lies outside them. The matched signals are collected into one partition, to avoid
# a proof run for every bit.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_ingress --allow-toplevel-iface-ports --keep-hierarchy
blackbox ldn_ingress_regs* ldn_ingress_slot* ldn_tier_key*
prep -top ldn_ingress
memory_map
opt_clean

[gate]
read_slang -F rtl/ldn_core.f --top ldn_ingress --allow-toplevel-iface-ports --keep-hierarchy
blackbox ldn_ingress_regs* ldn_ingress_slot* ldn_tier_key*
prep -top ldn_ingress
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 4
timeout 600
engine smtbmc bitwuzla
