#!/usr/bin/env bash
# proves the routed netlist of a block whose synthesis kept its units as modules, in two steps:
# the synthesized netlist part by part against the rtl (each unit against its own rtl at the
# parameters of its place, and the top's own logic with the units as black boxes), and then the
# routed netlist, written flat, against the whole synthesized netlist
# usage: tools/pnr_equiv_units.sh BLOCK TOP FILELIST BUDGET_SECONDS UNIT..
# PNR_EQ_NETLIST=synth proves the synthesized netlist alone
set -euo pipefail

block=$1
top=$2
list=$3
budget=$4
shift 4
units=("$@")
root=$(cd "$(dirname "$0")/.." && pwd -P)
run=$root/build/pnr/$block
work=$run/eq_units
netlist=$run/synth/$top.v

case ${PNR_EQ_NETLIST:-routed} in
  routed) routed=$run/results/asap7/$block/base/6_final.v ;;
  synth) routed="" ;;
  *) echo "PNR_EQ_NETLIST must be routed or synth"; exit 5 ;;
esac

libs=$(make -s -C "$root" --no-print-directory -f - print-libs <<'MK'
include tools/flow.mk
print-libs:
	@echo $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
MK
)

for input in "$netlist" "$run/synth/stages" $routed; do
  if [ ! -e "$input" ]; then
    echo "missing $input"
    exit 5
  fi
done

rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
if [ -n "$routed" ]; then
  cp "$routed" "$work/in/routed.v"
fi
cp -r "$run/synth/stages" "$work/in/stages"

lib_flags=()
lib_list=""
for lib in $libs; do
  lib_flags+=(--lib "$lib")
  lib_list="$lib_list'$lib', "
done

# top reference with every unit as a box, one box for each set of parameters
box_flags=()
for unit in "${units[@]}"; do
  box_flags+=(--blackbox "$unit")
done
cd "$root"
if ! gatesyn ref --top "$top" "${lib_flags[@]}" "${box_flags[@]}" --boxes-by-parameters \
  -f "$list" -o "$work/in/top_ref.v" > "$work/top_ref.log" 2>&1; then
  tail -n 20 "$work/top_ref.log"
  exit 4
fi

# Parts are found by instance: the reference names a unit's box by its parameters and the
# netlist names the unit's module in its own way, so the top's instances join the two. The top's
# netlist then loses the units' modules and names their instances as the boxes.
if ! python3 "$root/tools/pnr_units.py" "$top" "$work/in/top_ref.v" "$work/in/net.v" \
  "$work/parts.txt" "$work/in/top_net.v" "${units[@]}"; then
  echo "$block: the netlist does not keep the units, so no part is proved"
  exit 3
fi

# job DIR GOLDEN BOXES CANDIDATE GOLDEN_TOP CANDIDATE_TOP
# the top's reset synchronizer needs two edges, so reset is held for four
job() {
  mkdir -p "$1/in"
  ln -f "$work/in/$2" "$1/in/ref.v"
  ln -f "$work/in/$3" "$1/in/ref.v.boxes"
  ln -f "$work/in/$4" "$1/in/net.v"
  cp -rl "$work/in/stages" "$1/in/stages"
  cat > "$1/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$5'
verilog_design2_top: '$6'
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
}

job "$work/top" top_ref.v top_ref.v.boxes top_net.v "$top" "$top"
parts=(top)
while read -r name module unit values; do
  parameter_flags=()
  for value in $values; do
    parameter_flags+=(-G "$value")
  done
  if ! gatesyn ref --top "$unit" "${lib_flags[@]}" "${parameter_flags[@]}" -f "$list" \
    -o "$work/in/$name.ref.v" > "$work/$name.ref.log" 2>&1; then
    tail -n 20 "$work/$name.ref.log"
    exit 4
  fi
  job "$work/$name" "$name.ref.v" "$name.ref.v.boxes" net.v "$unit" "$module"
  parts+=("$name")
done < "$work/parts.txt"

# The routed netlist against the synthesized one, both whole and with the same libraries. The
# layout flattens the units and may remove logic that no output of the block depends on, so
# registers are free, as in the proofs against the rtl.
if [ -n "$routed" ]; then
  mkdir -p "$work/routed/in"
  ln -f "$work/in/net.v" "$work/routed/in/synth.v"
  ln -f "$work/in/routed.v" "$work/routed/in/routed.v"
  cat > "$work/routed/job.yaml" <<JOB
input_paths: ['in/synth.v', 'in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
golden_x: free
mode: reset
reset: {rst_ni: 0}
reset_cycles: 4
clock: ['clk_i']
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: $budget
JOB
  parts+=(routed)
fi

failed=0
for part in "${parts[@]}"; do
  cd "$work/$part"
  start=$(date +%s)
  set +e
  eqcheck --config job.yaml > run.log 2>&1
  code=$?
  set -e
  seconds=$(( $(date +%s) - start ))
  case $code in
    0) if [ "$part" = routed ]; then
         echo "$block: routed netlist equal to the synthesized netlist in $seconds s"
       else
         echo "$block: $part of the synthesized netlist equal to the rtl in $seconds s"
       fi ;;
    2) echo "$block: $part no answer after $seconds s, budget_wall_s $budget (a failure)" ;;
    *) echo "$block: $part failed with exit $code after $seconds s"; tail -n 4 run.log ;;
  esac
  if [ $code -ne 0 ]; then
    failed=$(( failed + 1 ))
  fi
done

if [ $failed -ne 0 ]; then
  echo "$block: $failed of ${#parts[@]} parts not proved"
  exit 1
fi
echo "$block: all ${#parts[@]} parts proved"
