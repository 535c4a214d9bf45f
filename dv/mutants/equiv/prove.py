#!/usr/bin/env python3
"""Proves a mutant of mutants.tsv equal to the design from reset with a miter in SymbiYosys.

prove.py ID builds build/equiv/ID with the sources that ID.sby lists, the mutant applied to a copy
of its file under the module name <module>_mutant, and the miter and proof file of this folder,
then runs the proof. Exit 0 only when every task of the proof passes.
"""
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))


def sections(proof):
    """The lines of each [section] of a proof file."""
    found = {}
    name = None
    for text in open(proof).read().split("\n"):
        text = text.strip()
        if text.startswith("[") and text.endswith("]"):
            name = text[1:-1]
            found[name] = []
        elif name and text and not text.startswith("#"):
            found[name].append(text)
    return found


def rtl_file(name):
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
        if name in names:
            return os.path.join(folder, name)
    sys.exit(f"prove: {name} is not in rtl")


def main():
    ident = sys.argv[1]
    rows = [line.rstrip("\n").split("\t") for line in open(os.path.join(HERE, "..", "mutants.tsv"))]
    row = next((r for r in rows if r[0] == ident), None)
    if row is None:
        sys.exit(f"prove: no mutant {ident}")
    _, _unit, path, line, _kind, old, new, _test = row[:8]
    module = os.path.splitext(os.path.basename(path))[0]
    proof = os.path.join(HERE, f"{ident}.sby")
    if not os.path.exists(proof):
        sys.exit(f"prove: no proof file {ident}.sby")
    parts = sections(proof)
    work = os.path.join(ROOT, "build", "equiv", ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    own = {f"{module}_mutant.sv", f"{module}_miter.sv"}
    for name in parts.get("files", []):
        if name not in own:
            shutil.copy(rtl_file(name), work)

    # the formal front end lacks $onehot: both copies take the same rewrite, which is exact
    for name in os.listdir(work):
        if name.endswith(".sv"):
            full = os.path.join(work, name)
            text = open(full).read()
            text = re.sub(r"\$onehot\((\w+)\)", r"((\1 != '0) && ((\1 & (\1 - 1'b1)) == '0))", text)
            open(full, "w").write(text)
    shutil.copy(os.path.join(HERE, f"{module}_miter.sv"), work)
    shutil.copy(proof, work)

    # the mutant, applied to the nearest line with the old text as the mutant runner does
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    places = [i for i, text in enumerate(lines) if text.strip() == old]
    if not places:
        sys.exit(f"prove: the old text of {ident} is not in {path}")
    number = min(places, key=lambda i: abs(i - (int(line) - 1)))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new
    text = re.sub(rf"\bmodule {module}\b", f"module {module}_mutant", "\n".join(lines), count=1)
    open(os.path.join(work, f"{module}_mutant.sv"), "w").write(text)

    proc = subprocess.run(["sby", "-f", f"{ident}.sby"], cwd=work, capture_output=True, text=True)
    print(proc.stdout[-2000:])
    tasks = parts.get("tasks") or [None]
    passed = proc.returncode == 0
    for task in tasks:
        folder = f"{ident}_{task.split()[0]}" if task else ident
        status_file = os.path.join(work, folder, "status")
        status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
        passed = passed and status == "PASS"
        print(f"prove: {folder} {status}")
    print(f"prove: {ident} {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
