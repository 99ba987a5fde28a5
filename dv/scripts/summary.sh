#!/usr/bin/env bash
# Summarize recorded verdicts
#
# Usage: dv/scripts/summary.sh KIND...
# Failed tests and surviving mutants named in dv/known_issues.txt are reported as known issues
# and do not fail.
set -uo pipefail

files=()
for kind in "$@"; do
  for file in build/results/"$kind"/*.res; do
    [ -e "$file" ] && files+=("$file")
  done
done

# Count verdicts, setting known issues apart
cat "${files[@]}" /dev/null | sort | awk -v known_file=dv/known_issues.txt '
  BEGIN {
    while ((getline line < known_file) > 0) {
      if (line ~ /^[ \t]*(#|$)/) continue
      split(line, word, /[ \t]+/)
      reason[word[1]] = substr(line, length(word[1]) + 2)
    }
  }
  $1 == "PASS" { passed++; if (($2 == "test" || $2 == "mutants") && $3 in reason) now_passing[$3] = 1 }
  $1 == "FAIL" && ($2 == "test" || $2 == "mutants") && $3 in reason { known++; print "known issue: " $3 " " $4 " (" reason[$3] ")"; next }
  $1 == "FAIL" { failed++; print "failed: " $2 " " $3 ($4 == "" ? "" : " " $4) }
  END {
    for (name in now_passing) print "note: known issue " name " passed at least one run"
    if (known) print known " known issues"
    if (passed + failed + known == 0) print "no check ran"
    printf "%d passed, %d failed\n", passed, failed
    exit (failed > 0 || passed + failed + known == 0)
  }'
