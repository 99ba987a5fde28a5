#!/usr/bin/env bash
# Layout verdict from the corner report
set -uo pipefail

report=$1
if [ ! -s "$report" ]; then
  echo "layout: no corner report at $report"
  exit 1
fi
cat "$report"

# Fail on negative slack, open nets, router violations or a short report
awk '
  $3 == "worst_slack_ps" { slacks++; if ($4 < 0) bad = 1 }
  $1 ~ /^(unrouted_nets|router_violations)$/ { counts++; if ($2 > 0) bad = 1 }
  END {
    if (slacks < 4 || counts < 2) { print "layout: the corner report is incomplete"; exit 1 }
    print (bad ? "layout: timing or routing fails" : "layout: clean at every corner")
    exit bad
  }
' "$report"
