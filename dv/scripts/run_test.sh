#!/usr/bin/env bash
# Run one registered test in one simulator, once per seed
#
# Usage: dv/scripts/run_test.sh sim|verilator NAME FILE_LIST TOP SEED...
# A Verilator run also writes a coverage database for every seed that passes, under
# build/coverage/NAME. The run folder keeps a stamp of the start and the seconds of each seed
# (times), from which the mutant run can take the unmutated verdicts.
# A run passes when it exits 0 and its last summary line reads "N passed, 0 failed" with N above 0.
# STOP_ON_FAIL=1 skips the seeds after a failure and ends a simulator run at its first error,
# TEST_TIMEOUT limits each run (seconds), and BUILD_JOBS sets the parallel jobs of the Verilator
# build (1 unless set).
set -uo pipefail

mode=$1
name=$2
file_list=$3
top=$4
shift 4
dir=build/test/$name/$mode
results=build/results/test/$name.$mode.res
databases=build/coverage/$name
coverage=()
if [ "$mode" = verilator ]; then
  coverage=(--coverage-line --coverage-user dv/coverage_waivers.vlt)
  mkdir -p "$databases"
  rm -f "$databases"/seed*.dat
fi
timeout_s=${TEST_TIMEOUT:-600}
build_jobs=${BUILD_JOBS:-1}
mkdir -p "$dir" "$(dirname "$results")"
: >"$results"
: >"$dir/times"
touch "$dir/started"

# Accept a log only with a clean closing line
judge() {
  local status=$1 log=$2 closing
  [ "$status" -eq 0 ] || return 1
  closing=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  [[ $closing =~ ^([0-9]+)\ passed,\ 0\ failed ]] && [ "${BASH_REMATCH[1]}" -gt 0 ]
}

# Record and print one verdict
record() {
  local verdict=$1 seed=$2 note=$3
  echo "$verdict test $name $mode-seed$seed" >>"$results"
  echo "$verdict test $name $mode seed $seed $note"
}

# Build once for Verilator, through ccache where it is installed
built=1
if [ "$mode" != sim ]; then
  if command -v ccache >/dev/null; then
    export OBJCACHE=${OBJCACHE:-ccache} CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  fi
  start=$SECONDS

  # Split the large functions of the design, because g++ took minutes on each counter bank
  # of 27,000 lines, and build the testbench initial blocks through the make include. The
  # rest is built at -O1 rather than Verilator's -Os, which took the ldn_policy bench from
  # 67 s to 59 s of build and from 49 s to 36 s for its three seeds.
  verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
    --x-assign unique --x-initial unique -j "$build_jobs" "${coverage[@]}" -F "$file_list" --top-module "$top" \
    --output-split-cfuncs 3000 -MAKEFLAGS "-f $PWD/dv/scripts/verilator_initial.mk OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    -Mdir "$dir/obj_dir" -o "$top" >"$dir/build.log" 2>&1 || built=0
  echo "$([ "$built" = 1 ] && echo built || echo "failed to build") test $name for $mode ($((SECONDS - start)) s, -j $build_jobs)"
fi

for seed in "$@"; do
  log=$dir/seed$seed.log
  if [ "$built" -eq 0 ]; then
    record FAIL "$seed" "(build failed, see $dir/build.log)"
    continue
  fi

  # Run one seed under the time limit
  start=$SECONDS
  if [ "$mode" = verilator ]; then
    timeout "$timeout_s" "$dir/obj_dir/$top" "+verilator+seed+$seed" +verilator+rand+reset+2 \
      "+verilator+coverage+file+$databases/seed$seed.dat" >"$log" 2>&1
  else
    timeout "$timeout_s" tools/sim.sh run "$file_list" "$top" "$seed" >"$log" 2>&1
  fi
  status=$?
  took=$((SECONDS - start))
  echo "$seed $took" >>"$dir/times"
  if judge "$status" "$log"; then
    record PASS "$seed" "($took s)"
  else
    record FAIL "$seed" "($took s, exit $status, see $log)"
    rm -f "$databases/seed$seed.dat"
    [ "${STOP_ON_FAIL:-0}" = 1 ] && break
  fi
done
exit 0
