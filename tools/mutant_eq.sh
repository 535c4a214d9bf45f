#!/usr/bin/env bash
# proves a mutant of dv/mutants/mutants.tsv equivalent to the rtl from reset on:
# the module of the mutated line is taken as written for the reference and synthesized with the
# mutant for the candidate, and eqcheck compares them with free registers after the reset
# usage: tools/mutant_eq.sh ID [BUDGET_SECONDS]
set -euo pipefail
trap 'echo "stopped with exit $? at line $LINENO; see the logs in build/mutant_eq/$id"' ERR

id=$1
budget=${2:-900}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/mutant_eq/$id${MUTANT_TOP:+_$MUTANT_TOP}
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "no mutant $id in the table"
  exit 4
fi
path=$(cut -f3 <<<"$row")
line=$(cut -f4 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
top=${MUTANT_TOP:-$(basename "$path" .sv)}

libs=$(make -s -C "$root" --no-print-directory -f - print-libs <<'EOF'
include tools/flow.mk
print-libs:
	@echo $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
EOF
)

rm -rf "$work"
mkdir -p "$work/in/golden" "$work/in/mutant"
cp -r "$root/rtl" "$work/in/golden/rtl"
cp -r "$root/rtl" "$work/in/mutant/rtl"

# the mutant, at the table's line or the nearest line with its text
python3 - "$work/in/mutant/$path" "$line" "$old" "$new" <<'EOF'
import sys
target, line, old, new = sys.argv[1], int(sys.argv[2]) - 1, sys.argv[3], sys.argv[4]
lines = open(target).read().split("\n")
if line >= len(lines) or lines[line].strip() != old:
    places = [i for i, text in enumerate(lines) if text.strip() == old]
    if not places:
        sys.exit(f"line {line + 1} of {target} no longer reads as the table says")
    line = min(places, key=lambda i: abs(i - line))
indent = lines[line][: len(lines[line]) - len(lines[line].lstrip())]
lines[line] = indent + new
open(target, "w").write("\n".join(lines))
print(f"mutated line {line + 1}: {new}")
EOF

lib_flags=""
lib_list=""
for lib in $libs; do
  lib_flags="$lib_flags --lib $lib"
  lib_list="$lib_list'$lib', "
done

cd "$work/in/golden"
gatesyn ref --top "$top" $lib_flags -D SYNTHESIS -f rtl/eb_large.f -o ref.v > ref.log 2>&1
cd "$work/in/mutant"
gatesyn --top "$top" $lib_flags --same-polarity -D SYNTHESIS --stages st \
  -o net.v -f rtl/eb_large.f > synth.log 2>&1

cd "$work"
cat > job.yaml <<EOF
input_paths:
  - ['in/golden/ref.v', 'in/golden/ref.v.boxes']
  - ['in/mutant/net.v', 'in/golden/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
coarse_cells: true
golden_x: free
mode: reset
reset: {rst_ni: 0}
reset_cycles: 2
clock: ['clk_i']
hints: ['in/mutant/st']
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: $budget
EOF

set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
tail -n 20 run.log
echo "exit $status"
exit $status
