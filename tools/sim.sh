#!/usr/bin/env bash
# Simulator wrapper
#
# Usage: tools/sim.sh check FILE_LIST TOP
#        tools/sim.sh run FILE_LIST TOP SEED [PLUSARGS...]
set -euo pipefail

mode=$1
file_list=$2
top=$3
shift 3

# Elaborate without running, or compile and run one seed
case $mode in
  check) exec poppy sim --lint-only --timescale 1ns/1ps -F "$file_list" --top "$top" ;;
  run)
    seed=$1
    shift
    exec poppy sim --timescale 1ns/1ps -F "$file_list" --top "$top" --seed "$seed" "$@"
    ;;
  *)
    echo "usage: $0 check|run FILE_LIST TOP [SEED]" >&2
    exit 2
    ;;
esac
