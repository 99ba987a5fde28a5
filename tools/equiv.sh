#!/usr/bin/env bash
# Equivalence of a netlist with its RTL
set -uo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP SYNTH_DIR NETLIST WORK_DIR" >&2
  exit 2
fi
top=$1
synth_dir=$2
netlist=$3
work_dir=$4
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-3}

# Check the inputs
for file in "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$synth_dir/stages/hints.lec" "$netlist"; do
  if [ ! -s "$file" ]; then
    echo "equiv: $top: $file is missing"
    exit 1
  fi
done

# Copy the inputs one folder below the working folder, because eqcheck refuses
# inputs in its own folder and paths through symbolic links
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(cd "$work_dir" && pwd -P)
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work_dir/in/"
cp -r "$synth_dir/stages" "$work_dir/in/stages"

# Drop tap, filler and decap cells, which have no pins and no logic
physical='^[ \t]*(TAPCELL|FILLER|DECAP)[A-Za-z0-9]*_ASAP7_75t_[RLS]L?[ \t]'
echo "equiv: $top: dropping $(grep -cE "$physical" "$netlist") physical-only cells from the netlist copy"
awk -v pattern="$physical" '
  $0 ~ pattern { skip = 1 }
  skip { if ($0 ~ /;[ \t]*$/) skip = 0; next }
  { print }
' "$netlist" >"$work_dir/in/netlist.v"

# Decompress the libraries into the working folder
libraries=()
for library in ${EQUIV_LIBS:?EQUIV_LIBS is not set}; do
  name=$(basename "${library%.gz}")
  case $library in
    *.gz) gzip -dc "$library" >"$work_dir/in/$name" ;;
    *) cp "$library" "$work_dir/in/$name" ;;
  esac
  libraries+=("'in/$name'")
done

# Report the open values of the RTL. Every unit proves with golden_x free,
# where the netlist must agree whatever such an x holds, so that a pass says
# the most. A unit whose RTL needs its x as a free choice can take
# EQUIV_GOLDEN_X=dont_care.
golden_x=${EQUIV_GOLDEN_X:-free}
if grep -Eq '^(x|z|undriven|full_case|parallel_case) ' "$synth_dir/ref.findings" 2>/dev/null; then
  echo "equiv: $top: the reference holds open values, proving with golden_x $golden_x:"
  grep -E '^(x|z|undriven|full_case|parallel_case) ' "$synth_dir/ref.findings" | head -n 20 | sed 's/^/    /'
fi

# Write the job
cat >"$work_dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libraries[*]}" | sed 's/,/, /g')]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget
threads: $threads
EOF

# Prove it, passing on exit 0 only
echo "equiv: $top: proving $(basename "$netlist") against the RTL, at most $budget s on $threads threads"
start=$SECONDS
(cd "$work_dir" && eqcheck --config job.yaml) >"$work_dir/run.log" 2>&1
status=$?
tail -n 20 "$work_dir/run.log"
elapsed=$((SECONDS - start))
case $status in
  0) verdict="equivalent" ;;
  1) verdict="NOT equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job, library or reference refused" ;;
  *) verdict="checker did not run" ;;
esac
printf 'equiv %s %s exit %d %d s\n' "$top" "${verdict// /_}" "$status" "$elapsed" >"$work_dir/verdict.txt"
echo "equiv: $top: $verdict (exit $status) after $elapsed s, log in $work_dir/run.log"
[ "$status" -eq 0 ]
