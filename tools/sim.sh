#!/usr/bin/env bash
# run one testbench in the simulator: sim.sh FILELIST TOP SEED [--random-start MODULE] [plusargs]
set -eu
files=$1
top=$2
seed=$3
shift 3
start=()
if [ "${1:-}" = "--random-start" ]; then
  start=(--two-state="random:$seed" --two-state-module "$2")
  shift 2
fi

# thread limit for runs that share the cores
threads=()
if [ -n "${EB_SIM_THREADS:-}" ]; then
  threads=(--threads "$EB_SIM_THREADS" --build-threads "$EB_SIM_THREADS")
fi

# a compiled image shared by the runs from reset, which dv/run_tests.py builds before the runs
# start so that no two runs write it at once
cache=()
if [ -n "${EB_SIM_CACHE:-}" ] && [ ${#start[@]} -eq 0 ]; then
  cache=(--cache "$EB_SIM_CACHE")
fi
exec poppy sim -f "$files" --top "$top" --seed "$seed" +seed="$seed" "${threads[@]}" "${start[@]}" "${cache[@]}" "$@"
