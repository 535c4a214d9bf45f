#!/usr/bin/env bash
# equivalence of one mutant of dv/mutants/mutants.tsv with the rtl: mutant_equiv.sh ID [BUILD]
#
# Two eqcheck runs make the chain. First the mutant's netlist against the original rtl, both
# from reset with their registers free, so a register whose value differs only where nothing
# reads it may differ. Then the same netlist against the mutant rtl, register by register, as
# for any synthesis result. Exit 0 only when both pass.
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
id=$1
build=${2:-large}
budget=${EQUIV_BUDGET_S:-3600}

row=$(grep -P "^${id}\t" "$root/dv/mutants/mutants.tsv") || {
  echo "mutant_equiv: no row ${id}"
  exit 4
}
IFS=$'\t' read -r _ _ path line _ old new _ <<<"$row"
top=$(basename "$path" .sv)
work=$root/build/equiv/$id-$build
libs=$(make -s --no-print-directory -C "$root" -f tools/flow.mk -f - print-libs <<'EOF'
print-libs:
	@echo $(SYNTH_CELL_LIBS)
EOF
)

rm -rf "$work"
mkdir -p "$work/gold" "$work/mutant" "$work/net"
cp -r "$root/rtl" "$work/mutant/rtl"

# the mutant, placed as the mutant runner places it
python3 - "$work/mutant/$path" "$line" "$old" "$new" <<'EOF'
import sys
target, line, old, new = sys.argv[1], int(sys.argv[2]) - 1, sys.argv[3], sys.argv[4]
lines = open(target).read().split("\n")
places = [i for i, text in enumerate(lines) if text.strip() == old]
if not places:
    sys.exit(f"mutant_equiv: {old!r} not found")
number = min(places, key=lambda i: abs(i - line))
indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + new
open(target, "w").write("\n".join(lines))
EOF

# references of both rtl texts and the netlist of the mutant
(cd "$root" && gatesyn ref --top "$top" -D SYNTHESIS -o "$work/gold/original.v" \
  -f "rtl/eb_$build.f") >"$work/gold/original.log" 2>&1
(cd "$work/mutant" && gatesyn ref --top "$top" -D SYNTHESIS -o "$work/gold/mutant.v" \
  -f "rtl/eb_$build.f") >"$work/gold/mutant.log" 2>&1
lib_args=()
for lib in $libs; do lib_args+=(--lib "$lib"); done
(cd "$work/mutant" && gatesyn --top "$top" "${lib_args[@]}" --same-polarity --threads 4 \
  -D SYNTHESIS -o "$work/net/mutant.v" -f "rtl/eb_$build.f") >"$work/net/synth.log" 2>&1

lib_list=$(printf "'%s', " $libs)
write_job() {
  local job=$1 golden=$2 claim=$3
  cat >"$work/$job.yaml" <<EOF
input_paths:
  - ['gold/$golden.v', 'gold/$golden.v.boxes']
  - ['net/mutant.v', 'gold/$golden.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
$claim
golden_x: free
coarse_cells: true
clock: ['clk_i']
budget_wall_s: $budget
report_json: '$job.json'
log_file: '$job.log'
EOF
}
write_job original original $'mode: reset\nregisters: free\nreset: {rst_ni: 0}\nreset_cycles: 1'
write_job mutant mutant $'mode: replace'

cd "$work"
status=0
for job in original mutant; do
  if eqcheck --config "$job.yaml" >"$job.out" 2>&1; then
    echo "$id $build $job: equivalent"
  else
    rc=$?
    echo "$id $build $job: not proved (exit $rc, see $work/$job.out)"
    status=1
  fi
done
exit $status
