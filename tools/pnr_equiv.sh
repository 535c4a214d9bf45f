#!/usr/bin/env bash
# proves the routed netlist of a layout block equal to its rtl from reset on
# usage: tools/pnr_equiv.sh BLOCK TOP FILELIST [BUDGET_SECONDS]
set -euo pipefail

block=$1
top=$2
list=$3
budget=${4:-1800}
root=$(cd "$(dirname "$0")/.." && pwd -P)
run=$root/build/pnr/$block
work=$run/eq
routed=$run/results/asap7/$block/base/6_final.v

libs=$(make -s -C "$root" --no-print-directory -f - print-libs <<'MK'
include tools/flow.mk
print-libs:
	@echo $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
MK
)

for input in "$routed" "$run/synth/stages"; do
  if [ ! -e "$input" ]; then
    echo "missing $input"
    exit 5
  fi
done

rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/net.v"
cp -r "$run/synth/stages" "$work/in/stages"

lib_flags=""
lib_list=""
for lib in $libs; do
  lib_flags="$lib_flags --lib $lib"
  lib_list="$lib_list'$lib', "
done

cd "$root"
if ! gatesyn ref --top "$top" $lib_flags -f "$list" -o "$work/in/ref.v" > "$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  exit 4
fi

# the top's reset synchronizer needs two edges, so reset is held for four
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
coarse_cells: true
golden_x: free
mode: reset
reset: {rst_ni: 0}
reset_cycles: 4
clock: ['clk_i']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: $budget
JOB

cd "$work"
start=$(date +%s)
set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
seconds=$(( $(date +%s) - start ))
tail -n 8 run.log
case $status in
  0) echo "$block: routed netlist equal to the rtl in $seconds s" ;;
  2) echo "$block: no answer after $seconds s, budget_wall_s $budget (a failure)" ;;
  *) echo "$block: equivalence check failed with exit $status after $seconds s" ;;
esac
exit $status
