#!/usr/bin/env bash
# Simulator wrapper
#
# Usage: tools/sim.sh check FILE_LIST TOP
#        tools/sim.sh run FILE_LIST TOP SEED [PLUSARGS...]
# SIM_THREADS, where set, caps the threads of a run and of its compile. STOP_ON_FAIL=1 ends a run
# at its first error.
set -euo pipefail

mode=$1
file_list=$2
top=$3
shift 3

# Keep compiled images in build/sim-cache, so that a file list compiles once for all its seeds and
# tests. Poppy checks every source and include file against an image before it reuses it. The seed
# and plusargs stay out of its key, and any other option starts a new image.
cache=$(cd "$(dirname "$0")/.." && pwd)/build/sim-cache

# Elaborate without running, or compile and run one seed
case $mode in
  check) exec poppy sim --lint-only --timescale 1ns/1ps -F "$file_list" --top "$top" ;;
  run)
    seed=$1
    shift
    mkdir -p "$cache"
    threads=()
    [ -z "${SIM_THREADS:-}" ] || threads=(--threads "$SIM_THREADS" --build-threads "$SIM_THREADS")

    # End the run at its first error when only its verdict is wanted, because a mutant that
    # breaks a handshake otherwise runs on to the watchdog
    stop=()
    [ "${STOP_ON_FAIL:-0}" != 1 ] || stop=(--stop-after-errors 1)
    exec poppy sim --cache "$cache" --timescale 1ns/1ps "${threads[@]}" "${stop[@]}" -F "$file_list" \
      --top "$top" --seed "$seed" "$@"
    ;;
  *)
    echo "usage: $0 check|run FILE_LIST TOP [SEED]" >&2
    exit 2
    ;;
esac
