#!/usr/bin/env bash
# Run the mutant table
#
# Usage: dv/mutants/run.sh [ID...]
# Each row is applied to its own copy of the tree under build/mutants, where its test runs in the
# simulator. The test is a unit test of dv/tests.mk, the same test under Verilator written as
# verilator:TEST, or a row of dv/tests/tests.list written as top:TEST:BUILD:SEED. A row passes
# only when killed, when it survives and its equivalence proof in dv/mutants/equiv/ID.eqy passes,
# or when it survives and dv/mutants/waivers.tsv gives the reason it cannot be caught: any other
# survivor, a row that no longer applies or does not build, a row with no test, and a row whose
# test fails without the mutant all count as failed.
set -uo pipefail

self=$(realpath "$0")
cd "$(dirname "$self")/../.." || exit 1
table=dv/mutants/mutants.tsv
work=build/mutants
results=build/results/mutants
separator=$'\037'
export TEST_TIMEOUT=${TEST_TIMEOUT:-300} STOP_ON_FAIL=1

# Copy the tree without build output
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$1"
}

# Name a top-level row as its test, build and seed
top_row() {
  [[ $1 =~ ^top:([a-z0-9_]+):([a-z0-9_]+):([0-9]+)$ ]] || return 1
  echo "${BASH_REMATCH[1]} ${BASH_REMATCH[2]} ${BASH_REMATCH[3]}"
}

# Name a unit test and the simulator that runs it
unit_run() {
  if [[ $1 =~ ^verilator:([a-z0-9_]+)$ ]]; then
    echo "${BASH_REMATCH[1]} verilator"
  else
    echo "$1 sim"
  fi
}

# Succeed if a test names a unit test or a row of the top-level list
test_known() {
  local row name
  if row=$(top_row "$1"); then
    awk -v row="$row" '{ sub(/#.*/, ""); if ($1 " " $2 " " $3 == row) found = 1 } END { exit !found }' \
      dv/tests/tests.list
  else
    read -r name _ <<<"$(unit_run "$1")"
    [ -n "$(make -s print-test T="$name")" ]
  fi
}

# Run one registered test in a copy; succeed if it ran and every seed passed
run_in() {
  local dir=$1 test=$2 results row name mode sim_args
  if row=$(top_row "$test"); then
    eval "sim_args=($(make -s --no-print-directory print-top-sim-args))"
    (cd "$dir" && python3 dv/tests/run_tests.py --only "^$row\$" --jobs 1 --timeout "$TEST_TIMEOUT" \
      "${sim_args[@]}" --out build/dv/sim) >"$dir/test.log" 2>&1 && grep -q '^1 passed, 0 failed$' "$dir/test.log"
    return
  fi
  read -r name mode <<<"$(unit_run "$test")"
  results=$dir/build/results/test/$name.$mode.res
  (cd "$dir" && dv/scripts/run_test.sh "$mode" "$name" $(make -s print-test T="$name")) >"$dir/test.log" 2>&1
  grep -q '^PASS' "$results" 2>/dev/null && ! grep -q '^FAIL' "$results"
}

# File list and top module of a test, for the build check
test_image() {
  local row
  if row=$(top_row "$1"); then
    read -r _ build _ <<<"$row"
    echo "dv/tb/ldn_tb_$build.f ldn_tb"
  else
    read -r name _ <<<"$(unit_run "$1")"
    make -s print-test T="$name"
  fi
}

# Seconds of each run of a test without a mutant, one a line, as make test (in .) or the run
# without a mutant (in build/mutants/base) recorded them
run_times() {
  local row name mode
  if row=$(top_row "$1"); then
    awk -v key="\"${row// /_}\":" '$1 == key { print $2 + 0 }' "$2/build/dv/sim/timings.json" 2>/dev/null
  else
    read -r name mode <<<"$(unit_run "$1")"
    awk '{ print $2 }' "$2/build/test/$name/$mode/times" 2>/dev/null
  fi
}

# Succeed if make test ran every seed of a test, or its top-level row, in its simulator, on the
# sources as they are now, and each run passed within the time limit of the mutant runs
passed_in_tree() {
  local test=$1 name mode dir results seed row
  if row=$(top_row "$test"); then
    dir=build/dv/sim
    grep -qx "PASS test top_${row// /_} sim" build/results/test/top.sim.res 2>/dev/null || return 1
  else
    read -r name mode <<<"$(unit_run "$test")"
    dir=build/test/$name/$mode results=build/results/test/$name.$mode.res
    [ -f "$results" ] && ! grep -q '^FAIL' "$results" || return 1
    for seed in $(make -s print-test T="$name" | cut -d' ' -f3-); do
      grep -qx "PASS test $name $mode-seed$seed" "$results" || return 1
    done
  fi
  [ -f "$dir/started" ] && [ -z "$(find rtl dv include Makefile tools -type f -newer "$dir/started" | head -n 1)" ] ||
    return 1
  run_times "$test" . | awk -v limit="$TEST_TIMEOUT" '$1 >= limit { over = 1 } END { exit NR == 0 || over }'
}

# Apply one row and judge it
one_row() {
  local id=$1 file line old new test dir found start=$SECONDS
  IFS=$separator read -r file line old new test < <(awk -F'\t' -v id="$id" -v OFS="$separator" \
    '$1 == id { print $2, $3, $4, $5, $6 }' "$table")
  dir=$work/$id

  # Drop the copy's compiled images with the verdict, because no other row can use them
  verdict() {
    rm -rf "$dir/build/sim-cache" "$dir"/build/test/*/verilator/obj_dir
    echo "$1 mutants $id $2" >"$results/$id.res"
    echo "$1 mutant $id $2 ($file:$line${test:+, $test}, $((SECONDS - start)) s)"
  }

  [ -n "$test" ] && test_known "$test" || { verdict FAIL no-test; return; }
  [ -f "$work/base/$test.fails" ] && { verdict FAIL test-fails-unmutated; return; }

  # Old text must stand exactly once on its line
  found=$(sed -n "${line}p" "$file" 2>/dev/null | awk -v old="$old" \
    '{ while ((k = index($0, old)) > 0) { count++; $0 = substr($0, k + length(old)) } } END { print count + 0 }')
  [ "$found" = 1 ] || { verdict FAIL not-applied; return; }

  copy_tree "$dir"
  awk -v line="$line" -v old="$old" -v new="$new" 'NR == line { k = index($0, old)
    $0 = substr($0, 1, k - 1) new substr($0, k + length(old)) } { print }' "$file" >"$dir/$file"

  # A build error is never a kill
  read -r file_list top _ <<<"$(test_image "$test")"
  (cd "$dir" && tools/sim.sh check "$file_list" "$top") >"$dir/check.log" 2>&1 ||
    { verdict FAIL no-build; return; }

  if run_in "$dir" "$test"; then
    if [ -f dv/mutants/equiv/"$id".eqy ]; then
      if (cd "$dir" && timeout 1800 eqy -f ../../../dv/mutants/equiv/"$id".eqy -d eqy) >"$dir/eqy.log" 2>&1; then
        verdict PASS "survived, proved equivalent"
      else
        verdict FAIL "survived, equivalence not proved"
      fi
    elif waiver=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/waivers.tsv) && [ -n "$waiver" ]; then
      verdict PASS "survived, waived: $waiver"
    else
      verdict FAIL survived
    fi
  else
    verdict PASS killed
  fi
}

if [ "${1:-}" = --one ]; then
  one_row "$2"
  exit 0
fi

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' 'NR > 1 && $1 != "" { print $1 }' "$table")
if [ ${#ids[@]} -eq 0 ]; then
  echo "no rows in the mutant table"
  exit 0
fi
rm -rf "$results" "$work"
mkdir -p "$results"

# Run the test of each chosen row once without a mutant, unless make test already passed it
for test in $(printf '%s\n' "${ids[@]}" | awk -F'\t' 'NR == FNR { chosen[$1] = 1; next }
    FNR > 1 && ($1 in chosen) && $6 != "" { print $6 }' - "$table" | sort -u); do
  test_known "$test" || continue
  if passed_in_tree "$test"; then
    echo "test $test passes without a mutant (make test)"
  elif { [ -d "$work/base" ] || copy_tree "$work/base"; } && run_in "$work/base" "$test"; then
    echo "test $test passes without a mutant"
  else
    echo "test $test fails without a mutant"
    touch "$work/base/$test.fails"
  fi
done

# Start the longest rows first: a row with an equivalence proof runs every seed and then the
# proof, and the others by the seconds of their test's runs without a mutant, top-level rows
# included
for id in "${ids[@]}"; do
  test=$(awk -F'\t' -v id="$id" '$1 == id { print $6 }' "$table")
  times=$(run_times "$test" .)
  [ -n "$times" ] || times=$(run_times "$test" "$work/base")
  seconds=$(awk '{ sum += $1 } END { printf "%d", sum }' <<<"$times")
  [ -f "dv/mutants/equiv/$id.eqy" ] && seconds=$((seconds + 100000))
  echo "$seconds $id"
done | sort -s -k1,1nr | cut -d' ' -f2 | xargs -P "${JOBS:-$(nproc)}" -I{} "$self" --one {}

# A row whose verdict could not be recorded fails, for example on a full disk
missing=0
for id in "${ids[@]}"; do
  if [ ! -s "$results/$id.res" ]; then
    echo "failed: mutants $id left no verdict"
    missing=1
  fi
done
# Count the verdicts of the whole run
cat "$results"/*.res 2>/dev/null | awk -v rows=${#ids[@]} '
  $1 == "PASS" && $4 == "killed" { killed++ }
  $1 == "PASS" && /proved equivalent/ { proved++ }
  $1 == "PASS" && /waived:/ { waived++ }
  $1 == "FAIL" { failed++ }
  END { printf "mutant rows: %d run, %d killed, %d proved equivalent, %d waived, %d failed\n",
    rows, killed, proved, waived, failed + rows - NR }'
dv/scripts/summary.sh mutants && [ "$missing" = 0 ]
