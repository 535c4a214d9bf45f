#!/usr/bin/env bash
# run one testbench in the simulator: sim.sh FILELIST TOP SEED [plusargs and options]
set -eu
files=$1
top=$2
seed=$3
shift 3
exec poppy sim -f "$files" --top "$top" --seed "$seed" +seed="$seed" "$@"
