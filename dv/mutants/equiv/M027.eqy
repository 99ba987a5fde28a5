# Equivalence of mutant M027 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant's loop starts two tiers early and reads reported two bits past its end. Verilator
# reads those bits as zero, and the simulator reads X, which an if takes as false, so both skip
# the two passes. The copy's line is edited first to read the bits as zero, because eqy would
# otherwise leave them free. The tiers are black boxes, and the matched signals are collected
# into one partition.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_commit --allow-toplevel-iface-ports --keep-hierarchy
blackbox ldn_commit_tier*
prep -top ldn_commit
memory_map
opt_clean

[gate]
!sed -i "178s/if (reported\[t\])/if ((t < NUM_TIERS) ? reported[t] : 1'b0)/" rtl/commit/ldn_commit.sv
!sed -n 178p rtl/commit/ldn_commit.sv | grep -qF "(t < NUM_TIERS) ? reported[t] : 1'b0"
read_slang -F rtl/ldn_core.f --top ldn_commit --allow-toplevel-iface-ports --keep-hierarchy
blackbox ldn_commit_tier*
prep -top ldn_commit
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 4
timeout 600
engine smtbmc bitwuzla
