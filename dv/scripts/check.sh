#!/usr/bin/env bash
# Run one check and record its verdict
#
# Usage: dv/scripts/check.sh KIND NAME -- COMMAND...
# The log goes to build/KIND/NAME.log, the verdict to build/results/KIND/NAME.res.
set -uo pipefail

kind=$1
name=$2
shift 3
log=build/$kind/$name.log
mkdir -p "build/$kind" "build/results/$kind"

# Run it and keep the whole output
start=$SECONDS
if "$@" >"$log" 2>&1; then
  verdict=PASS
else
  verdict=FAIL
fi
echo "$verdict $kind $name" >"build/results/$kind/$name.res"

# Report in one write, with the end of a failing log
report="$verdict $kind $name ($((SECONDS - start)) s)"
if [ "$verdict" = FAIL ]; then
  report+=$'\n'$(tail -n 15 "$log" | sed 's/^/    /')$'\n'"    full log: $log"
fi
echo "$report"
