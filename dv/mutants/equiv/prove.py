#!/usr/bin/env python3
"""Proves a mutant of mutants.tsv equal to the design from reset with a miter in SymbiYosys.

prove.py ID builds build/equiv/ID with the design's sources, the mutant applied to a copy of its
file under the module name <unit>_mutant, and the miter and proof file of this folder, then runs
the proof. Exit 0 only when the proof passes.
"""
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
SOURCES = ["rtl/eb_pkg.sv", "rtl/lib/eb_ram_pkg.sv", "rtl/lib/eb_secded_enc.sv",
           "rtl/lib/eb_secded_dec.sv", "rtl/lib/eb_ram_1rw.sv"]


def main():
    ident = sys.argv[1]
    rows = [line.rstrip("\n").split("\t") for line in open(os.path.join(HERE, "..", "mutants.tsv"))]
    row = next((r for r in rows if r[0] == ident), None)
    if row is None:
        sys.exit(f"prove: no mutant {ident}")
    _, unit, path, line, _kind, old, new, _test = row[:8]
    work = os.path.join(ROOT, "build", "equiv", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copy(os.path.join(ROOT, "rtl", "include", "eb_assert.svh"), work)
    for source in SOURCES + [path]:
        shutil.copy(os.path.join(ROOT, source), work)

    # the formal front end lacks $onehot: both copies take the same rewrite, which is exact
    for name in os.listdir(work):
        if name.endswith(".sv"):
            full = os.path.join(work, name)
            text = open(full).read()
            text = re.sub(r"\$onehot\((\w+)\)", r"((\1 != '0) && ((\1 & (\1 - 1'b1)) == '0))", text)
            open(full, "w").write(text)
    shutil.copy(os.path.join(HERE, f"{unit}_miter.sv"), work)
    shutil.copy(os.path.join(HERE, f"{ident}.sby"), work)

    # the mutant, applied to the nearest line with the old text as the mutant runner does
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    places = [i for i, text in enumerate(lines) if text.strip() == old]
    if not places:
        sys.exit(f"prove: the old text of {ident} is not in {path}")
    number = min(places, key=lambda i: abs(i - (int(line) - 1)))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new
    text = re.sub(rf"\bmodule {unit}\b", f"module {unit}_mutant", "\n".join(lines), count=1)
    open(os.path.join(work, f"{unit}_mutant.sv"), "w").write(text)

    proc = subprocess.run(["sby", "-f", f"{ident}.sby"], cwd=work, capture_output=True, text=True)
    status_file = os.path.join(work, ident, "status")
    status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
    print(proc.stdout[-2000:])
    print(f"prove: {ident} {status}")
    return 0 if proc.returncode == 0 and status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
