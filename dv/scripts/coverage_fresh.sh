#!/usr/bin/env bash
# Succeed when make test left a coverage database set that matches the sources
#
# Usage: dv/scripts/coverage_fresh.sh TEST...
set -uo pipefail

stamp=build/coverage/sources.stamp
[ -f "$stamp" ] || { echo "coverage: no Verilator test run recorded"; exit 1; }

# Check that every registered test has a Verilator verdict
for name in "$@" top; do
  if [ ! -s "build/results/test/$name.verilator.res" ]; then
    echo "coverage: no Verilator verdict for $name"
    exit 1
  fi
done

# Check that no source changed after the run started
changed=$(find rtl dv include Makefile tools -type f -newer "$stamp" 2>/dev/null | head -n 1)
if [ -n "$changed" ]; then
  echo "coverage: $changed changed after the last Verilator test run"
  exit 1
fi
exit 0
