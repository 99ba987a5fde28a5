# Equivalence of mutant M013 to the design, run by dv/mutants/run.sh in the mutant's copy.
# The mutant's extra pass reads store_select one bank past its end. Verilator reads that bit as
# zero, and the simulator reads X, which an if takes as false, so both skip the pass. The copy's
# line is edited first to read the bit as zero, so that the proof does not rest on how synthesis
# resolves it. The banks are black boxes, and the pool is taken at eight entries, where the
# mutant line runs the same way because none of its loops depends on the pool size.

[gold]
read_slang -F ../../../rtl/ldn_sim.f -F ../../../rtl/ldn_core.f --top ldn_stats_tier -G POOL_ENTRIES=8 --keep-hierarchy
blackbox ldn_stats_bank*
prep -top ldn_stats_tier
memory_map
opt_clean

[gate]
!sed -i "270s/if (store_select\[i\]\[k\])/if ((k < LANE_BANKS) ? store_select[i][k] : 1'b0)/" rtl/stats/ldn_stats_tier.sv
!sed -n 270p rtl/stats/ldn_stats_tier.sv | grep -qF "(k < LANE_BANKS) ? store_select[i][k] : 1'b0"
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
