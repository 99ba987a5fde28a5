# Equivalence of mutant M052 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The extra generate block writes only elements past the end of each entry array, which an
# out-of-range write leaves untouched, so the TCAM alone is compared. The loop bound does the same
# at every size, so the proof runs at 4 entries, where it decides in seconds.

[gold]
read_slang -F ../../../rtl/ldn_core.f --top ldn_cls_tcam --keep-hierarchy -G ENTRIES=4
prep -top ldn_cls_tcam
memory_map
opt_clean

[gate]
read_slang -F rtl/ldn_core.f --top ldn_cls_tcam --keep-hierarchy -G ENTRIES=4 -Wno-index-oob
prep -top ldn_cls_tcam
memory_map
opt_clean

[collect *]
group *

[strategy sby]
use sby
depth 2
timeout 900
engine smtbmc bitwuzla
