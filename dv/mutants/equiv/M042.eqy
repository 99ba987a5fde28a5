# Equivalence of mutant M042 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant's leading-zero loop runs one bit past the top of each divisor. Verilator reads that
# bit as zero, and the simulator reads X, which an if takes as false, so both skip the pass. The
# copy's line is edited first to read the bit as zero, so that the proof does not rest on how
# synthesis resolves it. The partitions are left apart, so that the multipliers, which are the
# same on both sides, are matched rather than solved.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_retry_recip --allow-toplevel-iface-ports --keep-hierarchy
prep -top ldn_retry_recip
memory_map
opt_clean

[gate]
!sed -i "s/if (divisor\[k\]\[i\])/if ((i < COUNT_W) ? divisor[k][i] : 1'b0)/" rtl/retry/ldn_retry_recip.sv
!grep -qF "(i < COUNT_W) ? divisor[k][i] : 1'b0" rtl/retry/ldn_retry_recip.sv
read_slang -F rtl/ldn_core.f --top ldn_retry_recip --allow-toplevel-iface-ports --keep-hierarchy
prep -top ldn_retry_recip
memory_map
opt_clean

[strategy sby]
use sby
depth 4
timeout 600
engine smtbmc bitwuzla
