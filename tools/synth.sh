#!/usr/bin/env bash
# Synthesis wrapper
#
# Usage: tools/synth.sh TOP FILE_LIST OUT_DIR [NAME=VALUE...]
set -uo pipefail

top=$1
out_dir=$3
log=$out_dir/synth.log
summary=$out_dir/summary.txt
mkdir -p "$out_dir"
rm -f "$summary"

# Build and keep the whole log
gatesyn "$(dirname "$0")/synth.tcl" "$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ] || [ ! -s "$summary" ]; then
  echo "synth: $top did not finish (exit $status), see $log"
  exit 1
fi

# Take the slack of the layout estimate and its latest path from the closing notes
estimate=$(sed -n 's/.*\[FLOW-040\].*is met with \([0-9.]*\) ps.*/\1/p; s/.*\[FLOW-040\].*is missed by \([0-9.]*\) ps.*/-\1/p' "$log" | tail -n 1)
path=$(sed -n 's/.*\[FLOW-046\] the latest path runs from \([^ ]*\) to \([^ ;,]*\).*/\1 \2/p' "$log" | tail -n 1)
{
  printf '%-21s %s\n' estimate_slack_ps "${estimate:-none}"
  printf '%-21s %s\n' estimate_start "${path%% *}"
  printf '%-21s %s\n' estimate_end "${path##* }"
} >>"$summary"

echo
cat "$summary"

# Fail on a missed clock with its own exit code, because the netlist is still
# written and a zero-delay gate-level run can use it
case $estimate in
  "")
    echo "synth: $top gave no layout estimate"
    exit 1
    ;;
  -*)
    echo "synth: $top misses the clock by ${estimate#-} ps in the layout estimate"
    exit 3
    ;;
  *) echo "synth: $top meets the clock in the layout estimate, ${estimate} ps to spare" ;;
esac
